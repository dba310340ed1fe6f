// ============================================================================
// tb_fabric.cpp : leaf-spine fabric model, T2, T2W and T5 tests
// ============================================================================
#include "tb_fabric.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <numeric>
#include <queue>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"
#include "tb_fabric_skew.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

namespace {

// -------------------------------------------------------------- fabric shape
// Rates are in bytes per cycle of the 320 MHz clock (3.125 ns).
constexpr int      kSpines       = 8;
constexpr int      kPerSpine     = kUplinks / kSpines;  // uplink u reaches spine u / 8
constexpr int      kRemoteLeaves = 48;
constexpr uint16_t kOurLeaf      = 100;
constexpr int      kWeakUplink   = 13;
constexpr double   kWeakShare    = 0.4;
constexpr double   kFullCap      = 36.0;
constexpr double   kLoad         = 0.7;
constexpr int64_t  kHop          = 32;
constexpr double   kUplinkBuffer = 2e6;
constexpr double   kMarkDepth[7] = {4e3, 8e3, 16e3, 32e3, 64e3, 128e3, 256e3};
constexpr double   kBgLow        = 0.2;
constexpr double   kBgHigh       = 0.7;
constexpr int64_t  kBgEpoch      = 50000;
constexpr double   kReverseRate  = 1.0;
constexpr double   kReverseLarge = 0.3;

// -------------------------------------------------------------- flow mix
constexpr double kAlpha     = 1.2;
constexpr double kSizeMin   = 2e3;
constexpr double kSizeMax   = 4e6;
constexpr int    kMtu       = 1500;
constexpr double kHostRate  = 18.0;
constexpr int    kBurst     = 32768;
constexpr int    kIdleMin   = 500;
constexpr int    kIdleMax   = 1500;
constexpr int    kNumGroups = 4;
constexpr uint8_t kGroupBase = 8;

// -------------------------------------------------------------- block configuration
constexpr uint32_t kQuantum   = 6;  // 64 ns
constexpr uint32_t kGapQuanta = 8;  // 512 ns, above the 83-cycle packet spacing of a burst
constexpr uint32_t kDreShift  = 6;
constexpr uint32_t kAgePeriod = 8;
constexpr double   kAgeCycles = kAgePeriod * 1024 / 3.125;  // one age period
constexpr double   kThrLoad[7] = {0.40, 0.50, 0.58, 0.66, 0.74, 0.82, 0.92};

// -------------------------------------------------------------- weighted group
// SPEED code c runs at kRate800 >> c and carries weight 8 >> c. The 400G
// members run at the T2 full link rate.
constexpr double  kRate800     = 2 * kFullCap;
constexpr uint8_t kWeakCode    = 2;  // 200G, the largest code within 320G
constexpr uint8_t kWeakWeight  = 3;  // 300G, the nearest weight to 320G

// -------------------------------------------------------------- run shape
constexpr int64_t kPreroll = 400000;  // above the 345k-cycle life of a 4 MB flow
constexpr int64_t kWarmup  = 60000;
constexpr int64_t kMeasure = 480000;
constexpr double  kTarget  = 1.15;
constexpr double  kCyclesPerUs = 320.0;
constexpr int     kRing        = 32;

// -------------------------------------------------------------- T5, adaptive gap
constexpr uint32_t kT5Quantum    = 7;  // 128 ns
constexpr double   kT5GapUs      = 200.0;
constexpr double   kT5ShortGapUs = 2.0;
constexpr double   kT5GapMinUs   = 2.0;
constexpr double   kT5BaseMaxUs  = 8.0;
constexpr double   kT5IdleMinUs  = 1.0;
constexpr double   kT5IdleMaxUs  = 64.0;
constexpr double   kT5OrderLimit = 0.001;
// One-way delays from the decision reach about 67 us in the fixed-gap
// variants, above the 32.8 us (256 units) that a shift of 0 can hold, so the
// unit is 512 ns.
constexpr uint32_t kT5StampShift = 2;
// A 4 MB flow is 123 bursts, each about 1.8k cycles of packets and 4.8k
// cycles of mean idle time, so it lives about 820k cycles.
constexpr int64_t  kT5Preroll    = 1000000;
// Reports need a finished window of the remote leaf and a sample in the next
// one, so the first report lands two to three windows (21k cycles each) in.
// The warm-up spans seven windows and the measurement 31 windows, 31 of the
// longest idle times.
constexpr int64_t  kT5Warmup     = 150000;
constexpr int64_t  kT5Measure    = 640000;
constexpr int64_t  kT5DrainMax   = 200000;

// -------------------------------------------------------------- helpers
int mark_of(double depth) {
  int mark = 0;
  for (double limit : kMarkDepth)
    if (depth >= limit) mark++;
  return mark;
}

// bounded Pareto
double pareto_mean() {
  double a = kAlpha, l = kSizeMin, h = kSizeMax;
  return std::pow(l, a) / (1 - std::pow(l / h, a)) * a / (a - 1) *
         (1 / std::pow(l, a - 1) - 1 / std::pow(h, a - 1));
}

double pareto_sample(double u) {
  double a = kAlpha, l = kSizeMin, h = kSizeMax;
  return l / std::pow(1 - u * (1 - std::pow(l / h, a)), 1 / a);
}

// -------------------------------------------------------------- uplink shape
struct Setup {
  std::string name;
  std::string fabric;  // printed description of the uplinks
  std::array<double, kUplinks> cap{};
  std::array<uint8_t, kUplinks> speed{};
  std::array<uint8_t, kUplinks> weight{};
  std::array<uint8_t, kUplinks> klass{};
  std::vector<std::string> classes;
  double rate800 = kFullCap;
  bool write_weights = false;
  bool enforce_target = false;

  // block registers beyond T2's, mirrored by the remote leaves
  SkewSetup skew = t2_skew();
  bool write_skew = false;

  // spine base delays, flow mix idle times and run length
  std::array<double, kSpines> base_us{};
  bool    log_idle    = false;
  int64_t preroll     = kPreroll;
  int64_t warmup      = kWarmup;
  int64_t measure     = kMeasure;
  bool    order_check = false;  // the T5 figures and their targets

  static SkewSetup t2_skew() {
    SkewSetup skew;
    skew.quantum = kQuantum;
    skew.gap     = kGapQuanta;
    for (int s = 0; s < kSpines; s++) skew.path_class[s] = static_cast<uint32_t>(s) * 0x11111111u;
    return skew;
  }
};

// nearest whole quanta of 2^q ns
uint32_t quanta_of(double us, uint32_t q) {
  return static_cast<uint32_t>(std::lround(us * 1000.0 / static_cast<double>(1u << q)));
}

// every uplink a full link read as 800G, the weak one at 40% with its own code
Setup t2_setup(int weak_speed) {
  Setup setup;
  setup.name    = "T2";
  setup.classes = {"full links", "weak link"};
  for (int u = 0; u < kUplinks; u++) {
    bool weak      = u == kWeakUplink;
    setup.cap[u]    = weak ? kFullCap * kWeakShare : kFullCap;
    setup.speed[u]  = static_cast<uint8_t>(weak ? weak_speed : 0);
    setup.weight[u] = 1;
    setup.klass[u]  = weak ? 1 : 0;
  }
  char text[200];
  snprintf(text, sizeof text, "uplink %d at %.0f%% capacity, %d remote leaves, %.1f bytes/cycle full link, "
           "SPEED code %d on the weak uplink", kWeakUplink, 100 * kWeakShare, kRemoteLeaves, kFullCap, weak_speed);
  setup.fabric = text;
  return setup;
}

// Codes run 3, 0, 1, 2 from uplink 0, so that every spine has two members of
// each speed and the weak uplink 13 is an 800G member.
Setup t2w_setup() {
  Setup setup;
  setup.name           = "T2W";
  setup.classes        = {"100G", "200G", "400G", "800G", "weak link"};
  setup.rate800        = kRate800;
  setup.write_weights  = true;
  setup.enforce_target = true;
  for (int u = 0; u < kUplinks; u++) {
    int code        = (u + 3) % 4;
    setup.cap[u]    = kRate800 / (1 << code);
    setup.speed[u]  = static_cast<uint8_t>(code);
    setup.weight[u] = static_cast<uint8_t>(8 >> code);
    setup.klass[u]  = static_cast<uint8_t>(3 - code);
  }
  setup.cap[kWeakUplink] *= kWeakShare;
  setup.speed[kWeakUplink]  = kWeakCode;
  setup.weight[kWeakUplink] = kWeakWeight;
  setup.klass[kWeakUplink]  = 4;
  char text[240];
  snprintf(text, sizeof text, "16 uplinks each of 100G 200G 400G 800G at %.1f %.1f %.1f %.1f bytes/cycle with "
           "WEIGHT 1 2 4 8, uplink %d (800G) at %.0f%% capacity with SPEED code %d and WEIGHT %d, %d remote leaves",
           kRate800 / 8, kRate800 / 4, kRate800 / 2, kRate800, kWeakUplink, 100 * kWeakShare, kWeakCode,
           kWeakWeight, kRemoteLeaves);
  setup.fabric = text;
  return setup;
}

// T2's uplinks and load with spine base delays of 0 to 8 us and flows idle
// for 1 to 64 us between bursts. Both kinds of leaf measure and report skew.
Setup t5_setup(bool adapt, double gap_us) {
  Setup setup          = t2_setup(2);
  setup.name           = "T5";
  setup.enforce_target = adapt;
  setup.write_skew     = true;
  setup.skew.skew_en   = true;
  setup.skew.adapt_en  = adapt;
  setup.skew.quantum   = kT5Quantum;
  setup.skew.stamp_shift = kT5StampShift;
  setup.skew.gap       = quanta_of(gap_us, kT5Quantum);
  setup.skew.gap_min   = quanta_of(kT5GapMinUs, kT5Quantum);
  for (int s = 0; s < kSpines; s++) setup.base_us[s] = kT5BaseMaxUs * s / (kSpines - 1);
  setup.log_idle    = true;
  setup.preroll     = kT5Preroll;
  setup.warmup      = kT5Warmup;
  setup.measure     = kT5Measure;
  setup.order_check = true;
  return setup;
}

// queue drained at cap and filled by a background fraction of cap
struct FluidQueue {
  double  depth = 0;
  int64_t last  = 0;
  double  bg    = 0;
  double  cap   = 1;
  void advance(int64_t now) {
    depth = std::max(0.0, depth + (bg - 1.0) * cap * static_cast<double>(now - last));
    last  = now;
  }
};

struct RemoteLeaf {
  uint16_t  id = 0;
  LeafClock clock;
  LeafSkew  skew;
  std::array<uint8_t, kUplinks> metric{};
  std::array<bool, kUplinks> seen{};
  std::array<bool, kUplinks> changed{};
  int rr_changed = 0;
  int rr_refresh = 0;

  // from-leaf entries for our leaf, learned from the feedback pairs of our picks
  std::array<uint8_t, kUplinks> remote{};
  std::array<bool, kUplinks> remote_seen{};
};

struct FlowState {
  Key      key;
  uint8_t  group     = 0;
  uint16_t leaf      = 0;  // remote leaf index
  uint8_t  lane      = 0;
  int64_t  left      = 0;
  int64_t  burst_left = 0;
  uint64_t serial    = 0;
  uint32_t next      = 0;  // number of its next packet
};

// a flow's packet, numbered in decision order
struct PacketId {
  uint64_t flow   = 0;
  uint32_t number = 0;
};

struct PacketIn {
  Key      key;
  uint8_t  group = 0;
  uint16_t leaf  = 0;
  uint16_t len   = 0;
  PacketId id;
};

enum EventType { kEvTx, kEvSpine, kEvRemote, kEvArrive };

// forward packet from its decision to the remote leaf
struct Packet {
  uint8_t  uplink  = 0;
  uint16_t leaf    = 0;  // remote leaf index
  uint16_t len     = 0;
  uint16_t stamp   = 0;  // dec_stamp of its decision
  int64_t  decided = 0;
  bool     counted = false;  // decided in the measurement window
  PacketId id;
};

struct Event {
  int64_t  at     = 0;
  uint64_t seq    = 0;
  int      type   = 0;
  uint8_t  ce     = 0;
  uint32_t shim   = 0;  // arrival shim, or the response shim of a forward packet
  Packet   packet;
  bool operator>(const Event& other) const {
    return at != other.at ? at > other.at : seq > other.seq;
  }
};

// transmitted packet waiting for the response that becomes its shim
struct TxPending {
  Packet   packet;
  uint64_t order = 0;  // place among the packets of its uplink
};

struct Outgoing {
  TxPending tx;
  bool      answered = false;
  uint8_t   ce       = 0;
  uint32_t  shim     = 0;
};

// packets of a flow decided and not yet delivered
struct FlowOrder {
  std::set<uint32_t> open;
};

// descriptor sent on a lane, found again by its decision
struct Sent {
  bool     valid = false;
  int64_t  t     = 0;
  PacketId id;
};

// -------------------------------------------------------------- fabric model
class Fabric {
 public:
  // The flow source has a generator of its own, because the fabric's draws
  // depend on the decisions and would otherwise shift the flows of one build.
  Fabric(uint64_t seed, const Setup& setup)
      : rng_(seed), source_(seed ^ 0x50A2CEull), setup_(setup), cap_(setup.cap) {
    for (double c : cap_) total_cap_ += c;

    // figures per uplink class
    size_t classes = setup_.classes.size();
    class_size_.resize(classes);
    for (int u = 0; u < kUplinks; u++) class_size_[setup_.klass[u]]++;
    slot_sum_.resize(classes);
    slot_low_.assign(classes, asl::kSlots);
    slot_high_.assign(classes, 0);
    local_samples_.resize(classes);
    remote_samples_.resize(classes);
    tie_chosen_.resize(classes);
    tie_expected_.resize(classes);
    single_.resize(classes);
    age_sum_.resize(classes);
    age_stale_.resize(classes);
    age_samples_.resize(classes);
    for (auto& leaf : fed_) leaf.fill(-1);

    flow_rate_ = kLoad * total_cap_ / pareto_mean();

    std::vector<uint16_t> ids;
    for (int id = 0; id < asl::kLeaves; id++)
      if (id != kOurLeaf) ids.push_back(static_cast<uint16_t>(id));
    std::shuffle(ids.begin(), ids.end(), rng_);
    leaf_index_.assign(asl::kLeaves, -1);
    for (int i = 0; i < kRemoteLeaves; i++) {
      remote_[i].id       = ids[i];
      leaf_index_[ids[i]] = i;
    }
    for (int s = 0; s < kSpines; s++) {
      for (int i = 0; i < kRemoteLeaves; i++) down_[s][i].cap = kFullCap;
      for (int k = 0; k < kPerSpine; k++) up_[s].cap += cap_[s * kPerSpine + k];
      base_[s] = std::llround(setup_.base_us[s] * kCyclesPerUs);
    }

    // Leaf clocks start anywhere in a 2^40 ns span, so their stamps and
    // windows wrap at their own times. They draw from a third generator to
    // leave T2's draws as they were.
    std::mt19937_64 clocks(seed ^ 0xC10C4ull);
    for (RemoteLeaf& leaf : remote_) leaf.clock.offset = clocks() & ((1ull << 40) - 1);
  }

  // every time of the source is counted from here, so all builds see one mix;
  // the source first runs unseen long enough for the largest flows to be in progress
  void start(int64_t now) {
    draw_background(now);
    next_flow_ = static_cast<double>(now - setup_.preroll) + exponential(source_, flow_rate_);
    for (int64_t c = now - setup_.preroll; c < now; c++) {
      new_flows(c);
      flow_packets(c);
      for (auto& lane : lanes_) lane.clear();
    }
    flows_preroll_ = flows_started_;
    next_reverse_  = static_cast<double>(now) + exponential(rng_, kReverseRate);
  }

  // -------------------------------------------------------------- block setup
  void configure(Env& env) {
    env.apb_write(reg::kLeafId, kOurLeaf);
    env.apb_write(reg::kSeed0, static_cast<uint32_t>(rng_()));
    env.apb_write(reg::kSeed1, static_cast<uint32_t>(rng_()));
    env.apb_write(reg::kQuantum, setup_.skew.quantum);
    env.apb_write(reg::kGap, setup_.skew.gap);
    env.apb_write(reg::kDreCfg, kDreShift);
    for (int i = 0; i < 7; i++) env.apb_write(static_cast<uint16_t>(reg::kDreThr0 + 4 * i), threshold(i));
    std::array<uint32_t, ASL_SPEED_COUNT> speed{};
    for (int u = 0; u < kUplinks; u++)
      speed[u / 16] |= static_cast<uint32_t>(setup_.speed[u]) << (2 * (u % 16));
    for (int i = 0; i < 4; i++) env.apb_write(static_cast<uint16_t>(reg::kSpeed0 + 4 * i), speed[i]);
    env.apb_write(reg::kAgePeriod, kAgePeriod);
    if (setup_.write_weights) {
      if (!env.set_weights(setup_.weight)) env.fail(setup_.name + ": a WEIGHT write was refused");
      if (env.model().weights() != setup_.weight) env.fail(setup_.name + ": weights not held as written");
    }

    if (setup_.write_skew) write_skew(env);

    // every group names all 64 uplinks, in its own order
    for (int g = 0; g < kNumGroups; g++) env.program_group(kGroupBase + g, group_slots());
    const SkewSetup& skew = setup_.skew;
    uint32_t ctrl = ASL_CTRL_CONG_EN_MASK | (skew.skew_en ? ASL_CTRL_SKEW_EN_MASK : 0) |
                    (skew.adapt_en ? ASL_CTRL_ADAPT_EN_MASK : 0);
    if (!env.apb_write(reg::kCtrl, ctrl)) env.fail(setup_.name + ": CTRL write refused");

    // the seeds are taken by the next init
    env.wait_init_done();
    if (!env.flush()) env.fail(setup_.name + ": flush refused");
    env.wait_init_done();
  }

  // Every field of PATH_CLASS(i) covers the uplinks of spine i.
  void write_skew(Env& env) {
    const SkewSetup& skew = setup_.skew;
    const std::pair<uint16_t, uint32_t> writes[] = {
        {ASL_REG_STAMP_SHIFT, skew.stamp_shift},   {ASL_REG_STAMP_EVERY, skew.stamp_every},
        {ASL_REG_SKEW_WINDOW, skew.skew_window},   {ASL_REG_SKEW_CLASSES, skew.skew_classes},
        {ASL_REG_SKEW_AGE, skew.skew_age},         {ASL_REG_GAP_MIN, skew.gap_min},
        {ASL_REG_GAP_MARGIN, skew.gap_margin},
    };
    for (const auto& write : writes)
      if (!env.apb_write(write.first, write.second))
        env.fail(setup_.name + ": write to " + hex(write.first) + " refused");
    for (int i = 0; i < static_cast<int>(ASL_PATH_CLASS_COUNT); i++)
      if (!env.apb_write(static_cast<uint16_t>(ASL_REG_PATH_CLASS(i)), skew.path_class[i]))
        env.fail(setup_.name + ": PATH_CLASS write refused");
  }

  // Slots go by largest remainder of 256 w / Sw, equal remainders in random
  // order. Equal weights give four slots each and draw nothing.
  std::vector<uint8_t> group_slots() {
    int sum = 0;
    for (uint8_t w : setup_.weight) sum += w;
    std::array<int, kUplinks> count{};
    int left = asl::kSlots;
    for (int u = 0; u < kUplinks; u++) {
      count[u] = asl::kSlots * setup_.weight[u] / sum;
      left -= count[u];
    }
    if (left > 0) {
      std::vector<int> order(kUplinks);
      std::iota(order.begin(), order.end(), 0);
      std::shuffle(order.begin(), order.end(), rng_);
      std::stable_sort(order.begin(), order.end(), [&](int a, int b) {
        return asl::kSlots * setup_.weight[a] % sum > asl::kSlots * setup_.weight[b] % sum;
      });
      for (int i = 0; i < left; i++) count[order[i]]++;
    }

    std::vector<uint8_t> slots;
    for (int round = 0; static_cast<int>(slots.size()) < asl::kSlots; round++)
      for (int u = 0; u < kUplinks; u++)
        if (count[u] > round) slots.push_back(static_cast<uint8_t>(u));
    std::shuffle(slots.begin(), slots.end(), rng_);

    weight_sum_ = sum;
    for (int u = 0; u < kUplinks; u++) {
      int c         = setup_.klass[u];
      slot_sum_[c] += count[u];
      slot_low_[c]  = std::min(slot_low_[c], count[u]);
      slot_high_[c] = std::max(slot_high_[c], count[u]);
    }
    return slots;
  }

  // DRE steady state at rate R: X - d = 64 R (2^s - 1) just after the decay of the port
  uint32_t threshold(int i) const {
    double full = 64.0 * setup_.rate800 * ((1u << kDreShift) - 1);
    return static_cast<uint32_t>(std::lround(full * kThrLoad[i]));
  }

  // -------------------------------------------------------------- decisions
  void place(Env& env, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    int64_t now  = env.cycle();
    Sent&   sent = sent_[ring(trace.t)][trace.lane & 3];
    if (trace.stamp != LeafClock{}.stamp(trace.t, setup_.skew)) stamp_wrong_++;
    if (!sent.valid || sent.t != trace.t) {
      env.fail(setup_.name + ": decision for a descriptor the fabric did not send");
      return;
    }
    sent.valid = false;
    if (kind == asl::kNoPath) {
      nopath_++;
      return;
    }
    int li = leaf_index_[trace.leaf & 0x3FF];
    if (li < 0) {
      env.fail(setup_.name + ": decision for a leaf the fabric does not know");
      return;
    }
    bool counted = in_window(now);
    if (counted) {
      placed_[uplink] += trace.len;
      placed_kind_[uplink][std::min<int>(kind, 3)] += trace.len;
      window_decisions_++;
      kinds_[kind & 7]++;
      if (kind == asl::kCong) count_choice(trace, uplink);
      gap_sum_ += trace.gap;
      gap_low_  = std::min<uint32_t>(gap_low_, trace.gap);
      gap_high_ = std::max<uint32_t>(gap_high_, trace.gap);
      if (trace.gap < setup_.skew.gap) gap_adapted_++;
    }
    auto last = last_uplink_.find(sent.id.flow);
    if (last != last_uplink_.end()) {
      if (counted && last->second != uplink) moves_++;
      last->second = uplink;
    } else {
      last_uplink_[sent.id.flow] = uplink;
    }
    FlowOrder& order = order_[sent.id.flow];
    if (queued_[uplink] + trace.len > kUplinkBuffer) {
      drops_[uplink]++;
      if (order.open.empty()) order_.erase(sent.id.flow);
      return;
    }
    queued_[uplink] += trace.len;
    max_queued_[uplink] = std::max(max_queued_[uplink], queued_[uplink]);
    double start  = std::max(static_cast<double>(now), free_[uplink]);
    double finish = start + trace.len / cap_[uplink];
    free_[uplink] = finish;
    order.open.insert(sent.id.number);
    if (counted) in_flight_++;

    Event ev;
    ev.at             = static_cast<int64_t>(std::ceil(finish));
    ev.type           = kEvTx;
    ev.packet.uplink  = uplink;
    ev.packet.leaf    = static_cast<uint16_t>(li);
    ev.packet.len     = trace.len;
    ev.packet.stamp   = trace.stamp;
    ev.packet.decided = trace.t;
    ev.packet.counted = counted;
    ev.packet.id      = sent.id;
    push(ev);
  }

  // -------------------------------------------------------------- one cycle
  void step(Env& env, CycleIn& in) {
    int64_t now = env.cycle();
    if (now >= next_bg_) draw_background(now);
    new_flows(now);
    flow_packets(now);
    for (int lane = 0; lane < kLanes; lane++) {
      Sent& sent = sent_[ring(now)][lane];
      sent.valid = false;
      if (lanes_[lane].empty()) continue;
      const PacketIn& pkt = lanes_[lane].front();
      asl::DescIn& desc   = in.desc[lane];
      desc.valid = true;
      desc.key   = pkt.key;
      desc.group = pkt.group;
      desc.leaf  = remote_[pkt.leaf].id;
      desc.len   = pkt.len;
      sent.valid = true;
      sent.t     = now;
      sent.id    = pkt.id;
      if (in_window(now)) offered_ += pkt.len;
      lanes_[lane].pop_front();
    }
    while (!events_.empty() && events_.top().at <= now) {
      Event ev = events_.top();
      events_.pop();
      handle(env, ev, now);
    }
    // Each transmitted packet waits on its lane for a pick, and the pick's
    // response becomes its shim (see respond).
    settle_picks(env);
    for (int lane = 0; lane < kLanes && !tx_fifo_.empty(); lane++) {
      TxPending tx = tx_fifo_.front();
      tx_fifo_.pop_front();
      in.tx[lane].valid    = true;
      in.tx[lane].uplink   = tx.packet.uplink;
      in.tx[lane].bytes    = tx.packet.len;
      pick_wait_[lane].push_back(tx);
    }
    for (int lane = 0; lane < kLanes; lane++) {
      if (pick_wait_[lane].empty()) continue;
      const Packet& packet = pick_wait_[lane].front().packet;
      in.pick[lane].valid  = true;
      in.pick[lane].leaf   = remote_[packet.leaf].id;
      in.pick[lane].uplink = packet.uplink;
      in.pick[lane].stamp  = packet.stamp;
      picked_[lane]        = true;
      pick_wait_max_       = std::max(pick_wait_max_, pick_wait_[lane].size());
    }
    reverse_packets(now);
    for (int lane = 0; lane < kLanes && !arr_fifo_.empty(); lane++) {
      in.arr[lane].valid = true;
      in.arr[lane].shim  = arr_fifo_.front();
      arr_fifo_.pop_front();
      arrivals_++;
    }
    if (in_window(now) && now % 256 == 0) {
      for (int u = 0; u < kUplinks; u++) {
        int m = env.model().local_metric(u) & 7;
        local_samples_[setup_.klass[u]][m]++;
      }
    }
    if (in_window(now) && now % 4096 == 0) {
      for (const RemoteLeaf& leaf : remote_)
        for (int u = 0; u < kUplinks; u++)
          if (leaf.seen[u]) remote_samples_[setup_.klass[u]][leaf.metric[u] & 7]++;
      for (const auto& leaf : fed_)
        for (int u = 0; u < kUplinks; u++) {
          double age = leaf[u] < 0 ? -1 : static_cast<double>(now - leaf[u]) / kAgeCycles;
          age_sum_[setup_.klass[u]] += std::max(age, 0.0);
          age_stale_[setup_.klass[u]] += age < 0 || age >= 2 ? 1 : 0;
          age_samples_[setup_.klass[u]]++;
        }
    }
  }

  // tile choices by class, and the share of a tie that the weights give each class
  void count_choice(const asl::DescTrace& trace, uint8_t uplink) {
    int c = setup_.klass[uplink];
    if (__builtin_popcountll(trace.tied) < 2) {
      single_[c]++;
      return;
    }
    tie_chosen_[c]++;
    std::vector<double> share(setup_.classes.size());
    double sum = 0;
    for (int u = 0; u < kUplinks; u++) {
      if (!((trace.tied >> u) & 1)) continue;
      share[setup_.klass[u]] += trace.weight_of(u);
      sum += trace.weight_of(u);
    }
    for (size_t k = 0; k < share.size(); k++) tie_expected_[k] += share[k] / sum;
  }

  // picks accepted in the last cycle
  void settle_picks(Env& env) {
    uint8_t accepted = env.pick_accepted();
    for (int lane = 0; lane < kLanes; lane++) {
      if (!picked_[lane]) continue;
      picked_[lane] = false;
      if (!((accepted >> lane) & 1)) continue;
      in_pick_[{env.cycle() - 1, lane}] = pick_wait_[lane].front();
      pick_wait_[lane].pop_front();
    }
  }

  // the response of a packet's pick leaves with the packet
  void respond(Env& env, int lane, uint32_t word) {
    settle_picks(env);
    int64_t now = env.cycle();
    auto found  = in_pick_.find({now - asl::kPickLatency, lane});
    if (found == in_pick_.end()) {
      env.fail(setup_.name + ": response without a waiting packet on lane " + std::to_string(lane));
      return;
    }
    uint8_t  uplink = found->second.packet.uplink;
    uint64_t order  = found->second.order;
    in_pick_.erase(found);
    std::deque<Outgoing>& line = outgoing_[uplink];
    if (line.empty() || order < line.front().tx.order || order - line.front().tx.order >= line.size()) {
      env.fail(setup_.name + ": response for a packet its uplink does not hold");
      return;
    }
    Outgoing& out = line[order - line.front().tx.order];
    out.answered  = true;
    out.ce        = asl::shim_cong(word);
    out.shim      = word;
    if (&out != &line.front()) held_++;

    // An uplink sends its packets in order, so a packet whose response came
    // first waits for the earlier ones.
    while (!line.empty() && line.front().answered) {
      Event ev;
      ev.at   = std::max(now + kHop - asl::kPickLatency, spine_at_[uplink]);
      ev.type = kEvSpine;
      ev.ce   = line.front().ce;
      ev.shim = line.front().shim;
      ev.packet = line.front().tx.packet;
      spine_at_[uplink] = ev.at;
      push(ev);
      line.pop_front();
    }
  }

  // -------------------------------------------------------------- report
  bool report(Env& env, const char* build, const char* variant) {
    const char* name = setup_.name.c_str();
    double window = static_cast<double>(setup_.measure);
    std::array<double, kUplinks> norm{};
    double mean = 0, high = 0, placed_total = 0;
    int argmax = 0;
    for (int u = 0; u < kUplinks; u++) {
      norm[u] = static_cast<double>(placed_[u]) / (cap_[u] * window);
      mean += norm[u] / kUplinks;
      placed_total += static_cast<double>(placed_[u]);
      if (norm[u] > high) {
        high   = norm[u];
        argmax = u;
      }
    }
    double offered = static_cast<double>(offered_) / (total_cap_ * window);
    printf("%s fabric: %d spines x %d uplinks, %s\n", name, kSpines, kPerSpine, setup_.fabric.c_str());
    printf("%s block: QUANTUM %u GAP %u DRE_CFG %u AGE_PERIOD %u DRE_THR", name, setup_.skew.quantum,
           setup_.skew.gap, kDreShift, kAgePeriod);
    for (int i = 0; i < 7; i++) printf(" %u", threshold(i));
    printf(" (load");
    for (double load : kThrLoad) printf(" %.2f", load);
    printf(" of %s), %d groups of all 64 uplinks\n", setup_.write_weights ? "an 800G link" : "a full link",
           kNumGroups);
    if (setup_.write_weights) {
      printf("%s slots: weight sum %d, slots of a member per class (mean, range, 256 w / Sw)", name, weight_sum_);
      for (int c = 0; c < static_cast<int>(setup_.classes.size()); c++) {
        int u = 0;
        while (setup_.klass[u] != c) u++;
        double groups = static_cast<double>(kNumGroups * class_size_[c]);
        printf("%s %s %.2f %d..%d %.2f", c ? "," : "", setup_.classes[c].c_str(), slot_sum_[c] / groups,
               slot_low_[c], slot_high_[c], 256.0 * setup_.weight[u] / weight_sum_);
      }
      printf("\n");
    }
    printf("%s flow mix: %llu flows (%llu before traffic start), Poisson arrivals, bounded Pareto alpha "
           "%.2f %.0f..%.0f bytes (mean %.0f), %d-byte bursts at %.0f bytes/cycle, offered %.3f of uplink "
           "capacity in the window (target %.2f)\n", name,
           static_cast<unsigned long long>(flows_started_), static_cast<unsigned long long>(flows_preroll_),
           kAlpha, kSizeMin, kSizeMax, pareto_mean(), kBurst, kHostRate, offered, kLoad);
    printf("%s window: cycles %lld..%lld, %llu decisions (keep %llu cong %llu hash %llu remap %llu), "
           "no-path %llu, uplink drops %llu, arrivals %llu, feedback changed %llu refresh %llu none %llu\n", name,
           static_cast<long long>(begin_), static_cast<long long>(begin_ + setup_.measure),
           (unsigned long long)window_decisions_, (unsigned long long)kinds_[0], (unsigned long long)kinds_[1],
           (unsigned long long)kinds_[2], (unsigned long long)kinds_[3], (unsigned long long)nopath_,
           (unsigned long long)total_drops(), (unsigned long long)arrivals_,
           (unsigned long long)fb_changed_, (unsigned long long)fb_refresh_, (unsigned long long)fb_none_);
    printf("%s forward feedback: %llu pairs from our picks reached remote leaves, %llu packets without one, "
           "reverse tags chosen with a reported entry %llu (before any report %llu), longest pick wait %zu packets\n",
           name, (unsigned long long)pairs_in_, (unsigned long long)pairs_none_, (unsigned long long)reverse_chosen_,
           (unsigned long long)reverse_random_, pick_wait_max_);
    printf("%s spine marks on forward packets:", name);
    for (int m = 0; m < 8; m++) printf(" %d:%llu", m, (unsigned long long)marks_[m]);
    print_samples("local metric samples", local_samples_);
    print_samples("remote leaf entries for us,", remote_samples_);
    printf("\n%s normalized utilization per uplink:", name);
    for (int u = 0; u < kUplinks; u++) printf("%s%.3f", u % 16 ? " " : "\n  ", norm[u]);
    printf("\n%s normalized utilization per class (mean, min, max):", name);
    for (int c = 0; c < static_cast<int>(setup_.classes.size()); c++) {
      double sum = 0, low = 1e9, top = 0;
      for (int u = 0; u < kUplinks; u++) {
        if (setup_.klass[u] != c) continue;
        sum += norm[u];
        low = std::min(low, norm[u]);
        top = std::max(top, norm[u]);
      }
      printf("%s %s %.3f %.3f %.3f", c ? "," : "", setup_.classes[c].c_str(), sum / class_size_[c], low, top);
    }
    std::array<int, kUplinks> rank{};
    std::iota(rank.begin(), rank.end(), 0);
    std::stable_sort(rank.begin(), rank.end(), [&](int a, int b) { return norm[a] > norm[b]; });
    printf("\n%s highest uplinks:", name);
    for (int i = 0; i < 6; i++)
      printf("%s %d %s %.3f", i ? "," : "", rank[i], setup_.classes[setup_.klass[rank[i]]].c_str(), norm[rank[i]]);
    printf("\n%s normalized utilization per class by kind (keep, congestion, hash, remap):", name);
    for (int c = 0; c < static_cast<int>(setup_.classes.size()); c++) {
      printf("%s %s", c ? "," : "", setup_.classes[c].c_str());
      for (int k = 0; k < 4; k++) {
        double sum = 0;
        for (int u = 0; u < kUplinks; u++)
          if (setup_.klass[u] == c) sum += static_cast<double>(placed_kind_[u][k]) / (cap_[u] * window);
        printf(" %.3f", sum / class_size_[c]);
      }
    }
    printf("\n%s tile choices per class (with two or more tied and their weight share of those ties, with one "
           "tied, both per unit of weight):", name);
    for (int c = 0; c < static_cast<int>(setup_.classes.size()); c++) {
      double units = 0;
      for (int u = 0; u < kUplinks; u++)
        if (setup_.klass[u] == c) units += setup_.weight[u];
      printf("%s %s %llu %.0f %llu %.0f %.0f", c ? "," : "", setup_.classes[c].c_str(),
             (unsigned long long)tie_chosen_[c], tie_expected_[c], (unsigned long long)single_[c],
             tie_chosen_[c] / units, single_[c] / units);
    }
    printf("\n%s feedback age of our from-leaf entries per class (mean age periods, share of two or more):", name);
    for (int c = 0; c < static_cast<int>(setup_.classes.size()); c++)
      printf("%s %s %.2f %.3f", c ? "," : "", setup_.classes[c].c_str(),
             age_samples_[c] ? age_sum_[c] / age_samples_[c] : 0.0,
             age_samples_[c] ? static_cast<double>(age_stale_[c]) / age_samples_[c] : 0.0);
    printf("\n%s weak uplink %d: normalized %.3f, largest queue %.0f bytes\n", name, kWeakUplink,
           norm[kWeakUplink], max_queued_[kWeakUplink]);

    bool ok = true;
    if (setup_.order_check) ok = report_skew(env, build, variant);

    double figure = mean > 0 ? high / mean : 0;
    bool full     = std::string(build) == "full";
    if (variant)
      printf("%s variant %s build=%s max/mean normalized uplink utilization %.4f (max %.4f on uplink %d, "
             "mean %.4f), not the %s configuration\n", name, variant, build, figure, high, argmax, mean, name);
    else if (full)
      printf("%s build=%s max/mean normalized uplink utilization %.4f (max %.4f on uplink %d, mean %.4f) "
             "target <= %.2f %s\n", name, build, figure, high, argmax, mean, kTarget,
             figure <= kTarget ? "MET" : "MISSED");
    else
      printf("%s build=%s max/mean normalized uplink utilization %.4f (max %.4f on uplink %d, mean %.4f) "
             "comparison figure\n", name, build, figure, high, argmax, mean);

    if (placed_total <= 0 || window_decisions_ == 0) {
      env.fail(setup_.name + ": no decisions in the measurement window");
      ok = false;
    }
    if (stamp_wrong_) {
      env.fail(setup_.name + ": " + std::to_string(stamp_wrong_) + " decisions with a stamp other than st(t)");
      ok = false;
    }
    if (offered < kLoad - 0.05 || offered > kLoad + 0.05) {
      env.fail(setup_.name + ": offered load " + std::to_string(offered) + " outside 0.65..0.75");
      ok = false;
    }
    if (setup_.enforce_target && full && !variant && !(figure <= kTarget)) {
      char text[120];
      snprintf(text, sizeof text, ": max/mean %.4f above the target %.2f", figure, kTarget);
      env.fail(setup_.name + text);
      ok = false;
    }
    return ok;
  }

  // -------------------------------------------------------------- skew and order report
  bool report_skew(Env& env, const char* build, const char* variant) {
    const char* name      = setup_.name.c_str();
    const SkewSetup& skew = setup_.skew;
    double quantum_ns     = static_cast<double>(1u << skew.quantum);
    double unit_ns        = static_cast<double>(1u << (skew.quantum + skew.stamp_shift));
    double unit_cycles    = unit_ns / 3.125;
    printf("%s adaptive gap: CTRL.SKEW_EN %d ADAPT_EN %d, QUANTUM %u (%.0f ns), GAP %u quanta (%.3f us), "
           "GAP_MIN %u quanta (%.3f us), GAP_MARGIN %u quanta, STAMP_SHIFT %u (unit %.0f ns), STAMP_EVERY %u, "
           "SKEW_WINDOW %u ticks (%.1f us), SKEW_CLASSES %u, SKEW_AGE %u, PATH_CLASS of spine s = s\n", name,
           skew.skew_en, skew.adapt_en, skew.quantum, quantum_ns, skew.gap, skew.gap * quantum_ns / 1000,
           skew.gap_min, skew.gap_min * quantum_ns / 1000, skew.gap_margin, skew.stamp_shift, unit_ns,
           skew.stamp_every, skew.skew_window, skew.skew_window * 1.024, skew.skew_classes, skew.skew_age);
    printf("%s spine base delays (us):", name);
    for (int s = 0; s < kSpines; s++) printf(" %.3f", setup_.base_us[s]);
    printf("\n%s one-way delay of window packets from decision to remote leaf per spine (mean, max us):", name);
    for (int s = 0; s < kSpines; s++)
      printf("%s %.2f %.2f", s ? "," : "",
             delay_count_[s] ? delay_sum_[s] / static_cast<double>(delay_count_[s]) / kCyclesPerUs : 0.0,
             static_cast<double>(delay_high_[s]) / kCyclesPerUs);
    int phase_low = 512, phase_high = -1;
    for (const RemoteLeaf& leaf : remote_) {
      int phase  = (leaf.clock.stamp(begin_, skew) - LeafClock{}.stamp(begin_, skew)) & 0x1FF;
      phase_low  = std::min(phase_low, phase);
      phase_high = std::max(phase_high, phase);
    }
    printf("\n%s remote leaf clocks: stamp less the block's stamp %d..%d units over %d leaves\n", name, phase_low,
           phase_high, kRemoteLeaves);

    // SKEW_INFO was read at the end of the window
    printf("%s skew per remote leaf at the end of the window, in %.0f ns units (leaf: block's report R, age, gap G "
           "in quanta | leaf's own result, spread of one-way delay in its last window | leaf's report from the "
           "block, leaf's gap):", name, unit_ns);
    uint64_t g_sum = 0, r_sum = 0;
    uint32_t g_low = ~0u, g_high = 0;
    for (int i = 0; i < kRemoteLeaves; i++) {
      const RemoteLeaf& leaf = remote_[i];
      uint32_t info    = i < static_cast<int>(skew_info_.size()) ? skew_info_[i] : 0;
      uint32_t report  = (info & ASL_SKEW_INFO_REPORT_MASK) >> ASL_SKEW_INFO_REPORT_SHIFT;
      uint32_t age     = (info & ASL_SKEW_INFO_AGE_MASK) >> ASL_SKEW_INFO_AGE_SHIFT;
      uint32_t gap     = (info & ASL_SKEW_INFO_GAP_MASK) >> ASL_SKEW_INFO_GAP_SHIFT;
      double   spread  = spread_[i].last < 0 ? -1 : static_cast<double>(spread_[i].last) / unit_cycles;
      uint32_t window  = leaf.clock.window(begin_ + setup_.measure, skew);
      printf("%s%4u: %3u %u %4u | %3u %5.1f | %3u %4u", i % 4 ? "   " : "\n  ", leaf.id, report, age, gap,
             leaf.skew.result(), spread, leaf.skew.report(), leaf.skew.gap(window, skew));
      g_sum += gap;
      r_sum += report;
      g_low  = std::min(g_low, gap);
      g_high = std::max(g_high, gap);
    }
    printf("\n%s block gaps in use at the end of the window (SKEW_INFO): min %u mean %.1f max %u quanta, mean report "
           "%.1f units\n", name, g_low, static_cast<double>(g_sum) / kRemoteLeaves, g_high,
           static_cast<double>(r_sum) / kRemoteLeaves);
    printf("%s gaps of window decisions: min %u mean %.1f max %u quanta, %llu of %llu below GAP\n", name,
           window_decisions_ ? gap_low_ : 0, window_decisions_ ? static_cast<double>(gap_sum_) / window_decisions_ : 0.0,
           gap_high_, (unsigned long long)gap_adapted_, (unsigned long long)window_decisions_);
    uint64_t samples = 0, results = 0, reports = 0;
    for (const RemoteLeaf& leaf : remote_) {
      samples += leaf.skew.samples();
      results += leaf.skew.results();
      reports += leaf.skew.reports();
    }
    printf("%s stamps and reports: block stamps reaching remote leaves %llu, measured %llu, results %llu; block "
           "reports taken by remote leaves %llu; remote leaf stamps sent %llu, reports sent %llu\n", name,
           (unsigned long long)stamps_in_, (unsigned long long)samples, (unsigned long long)results,
           (unsigned long long)reports, (unsigned long long)stamps_out_, (unsigned long long)reports_out_);

    int64_t end   = env.cycle();
    int64_t drain = end - (begin_ + setup_.measure);
    printf("%s run: cycles 0..%lld (%.1f us simulated), configuration and warm-up to %lld, window %lld cycles "
           "(%.1f us), drain %lld cycles; source run alone %lld cycles before traffic; %llu decisions, %llu in "
           "the window\n", name, static_cast<long long>(end), static_cast<double>(end) / kCyclesPerUs,
           static_cast<long long>(begin_), static_cast<long long>(setup_.measure),
           static_cast<double>(setup_.measure) / kCyclesPerUs, static_cast<long long>(drain),
           static_cast<long long>(setup_.preroll), (unsigned long long)env.stats().decisions,
           (unsigned long long)window_decisions_);
    printf("%s order: %llu window packets delivered, %llu out of order, %llu not delivered by the end, %llu path "
           "moves of flows in the window, %llu responses held for an earlier packet of their uplink\n", name,
           (unsigned long long)delivered_, (unsigned long long)out_of_order_, (unsigned long long)in_flight_,
           (unsigned long long)moves_, (unsigned long long)held_);

    double share = delivered_ ? static_cast<double>(out_of_order_) / static_cast<double>(delivered_) : 1.0;
    bool full    = std::string(build) == "full";
    if (variant)
      printf("%s variant %s build=%s out-of-order deliveries %.4f%% of packets, not the %s configuration\n", name,
             variant, build, 100 * share, name);
    else
      printf("%s build=%s out-of-order deliveries %.4f%% of packets (%llu of %llu) target <= %.1f%% %s\n", name,
             build, 100 * share, (unsigned long long)out_of_order_, (unsigned long long)delivered_,
             100 * kT5OrderLimit, share <= kT5OrderLimit && in_flight_ == 0 ? "MET" : "MISSED");

    bool ok = true;
    if (lost_track_) {
      env.fail(setup_.name + ": " + std::to_string(lost_track_) + " packets reached a leaf untracked");
      ok = false;
    }
    if (delivered_ == 0) {
      env.fail(setup_.name + ": no window packet delivered");
      ok = false;
    }
    if (skew_info_.size() != static_cast<size_t>(kRemoteLeaves)) {
      env.fail(setup_.name + ": SKEW_INFO not read for every remote leaf");
      ok = false;
    }
    if (setup_.enforce_target && full && !variant) {
      if (in_flight_) {
        env.fail(setup_.name + ": " + std::to_string(in_flight_) + " window packets not delivered, order not known");
        ok = false;
      }
      if (!(share <= kT5OrderLimit)) {
        char text[120];
        snprintf(text, sizeof text, ": out-of-order share %.4f%% above the target %.1f%%", 100 * share,
                 100 * kT5OrderLimit);
        env.fail(setup_.name + text);
        ok = false;
      }
    }
    return ok;
  }

  // report, age and gap of every remote leaf as the block holds them
  void read_skew_info(Env& env) {
    skew_info_.clear();
    for (const RemoteLeaf& leaf : remote_) {
      env.apb_write(ASL_REG_SKEW_LEAF, leaf.id);
      bool err      = false;
      uint32_t info = env.apb_read(ASL_REG_SKEW_INFO, &err);
      if (err) env.fail(setup_.name + ": SKEW_INFO read refused");
      skew_info_.push_back(info);
    }
  }

  void open_window(int64_t now) { begin_ = now; }
  int64_t window_end() const { return begin_ + setup_.measure; }
  uint64_t in_flight() const { return in_flight_; }

 private:
  static double uniform(std::mt19937_64& gen) { return std::uniform_real_distribution<double>(0, 1)(gen); }
  static double exponential(std::mt19937_64& gen, double rate) { return -std::log(1 - uniform(gen)) / rate; }
  bool in_window(int64_t c) const { return begin_ >= 0 && c >= begin_ && c < begin_ + setup_.measure; }
  static int ring(int64_t c) { return static_cast<int>(c % kRing); }

  void print_samples(const char* what, const std::vector<std::array<uint64_t, 8>>& samples) const {
    printf("\n%s %s", setup_.name.c_str(), what);
    for (size_t c = 0; c < samples.size(); c++) {
      printf(" %s:", setup_.classes[c].c_str());
      for (int m = 0; m < 8; m++) printf(" %d:%llu", m, (unsigned long long)samples[c][m]);
    }
  }

  void push(Event ev) {
    ev.seq = seq_++;
    events_.push(ev);
  }

  uint64_t total_drops() const {
    uint64_t sum = 0;
    for (uint64_t d : drops_) sum += d;
    return sum;
  }

  void draw_background(int64_t now) {
    for (auto& spine : down_)
      for (FluidQueue& q : spine) {
        q.advance(now);
        q.bg = kBgLow + (kBgHigh - kBgLow) * uniform(rng_);
      }
    next_bg_ = now + kBgEpoch;
  }

  // -------------------------------------------------------------- traffic source
  void new_flows(int64_t now) {
    while (next_flow_ <= static_cast<double>(now)) {
      FlowState flow;
      for (auto& word : flow.key.word) word = static_cast<uint32_t>(source_());
      flow.group      = static_cast<uint8_t>(kGroupBase + source_() % kNumGroups);
      flow.leaf       = static_cast<uint16_t>(source_() % kRemoteLeaves);
      flow.lane       = static_cast<uint8_t>(source_() % kLanes);
      flow.left       = static_cast<int64_t>(pareto_sample(uniform(source_)));
      flow.burst_left = kBurst;
      flow.serial     = flows_started_;
      uint32_t id;
      if (!free_ids_.empty()) {
        id = free_ids_.back();
        free_ids_.pop_back();
        flows_[id] = flow;
      } else {
        id = static_cast<uint32_t>(flows_.size());
        flows_.push_back(flow);
      }
      schedule_.push({now, id});
      flows_started_++;
      next_flow_ += exponential(source_, flow_rate_);
    }
  }

  void flow_packets(int64_t now) {
    while (!schedule_.empty() && schedule_.top().first <= now) {
      uint32_t id = schedule_.top().second;
      schedule_.pop();
      FlowState& flow = flows_[id];
      PacketIn pkt;
      pkt.key   = flow.key;
      pkt.group = flow.group;
      pkt.leaf  = flow.leaf;
      pkt.len   = static_cast<uint16_t>(std::max<int64_t>(64, std::min<int64_t>(kMtu, flow.left)));
      pkt.id    = {flow.serial, flow.next++};
      lanes_[flow.lane].push_back(pkt);
      flow.left -= pkt.len;
      flow.burst_left -= pkt.len;
      if (flow.left <= 0) {
        free_ids_.push_back(id);
        continue;
      }
      int64_t next;
      if (flow.burst_left <= 0) {
        flow.burst_left = kBurst;
        if (setup_.log_idle) {
          double span = std::log(kT5IdleMaxUs / kT5IdleMinUs);
          next = now + std::llround(kT5IdleMinUs * std::exp(span * uniform(source_)) * kCyclesPerUs);
        } else {
          next = now + kIdleMin + static_cast<int64_t>(source_() % (kIdleMax - kIdleMin + 1));
        }
      } else {
        double spacing = pkt.len / kHostRate * (0.9 + 0.2 * uniform(source_));
        next = now + std::max<int64_t>(1, std::lround(spacing));
      }
      schedule_.push({next, id});
    }
  }

  // -------------------------------------------------------------- fabric events
  void handle(Env& env, const Event& ev, int64_t now) {
    (void)env;
    const Packet& packet = ev.packet;
    switch (ev.type) {
      case kEvTx: {
        queued_[packet.uplink] -= packet.len;
        TxPending tx{packet, sent_order_[packet.uplink]++};
        tx_fifo_.push_back(tx);
        outgoing_[packet.uplink].push_back({tx});
        break;
      }
      case kEvSpine: {
        int spine     = packet.uplink / kPerSpine;
        FluidQueue& q = down_[spine][packet.leaf];
        q.advance(now);
        int mark = mark_of(q.depth);
        marks_[mark]++;
        q.depth += packet.len;
        Event next = ev;
        next.type = kEvRemote;
        next.ce   = static_cast<uint8_t>(std::max<int>(ev.ce, mark));
        next.at   = now + static_cast<int64_t>(std::ceil(q.depth / q.cap)) + kHop + base_[spine];
        push(next);
        break;
      }
      case kEvRemote:
        deliver(ev, now);
        break;
      case kEvArrive:
        arr_fifo_.push_back(ev.shim);
        if (asl::shim_kind(ev.shim) == asl::kShimPair)
          fed_[leaf_index_[asl::shim_leaf(ev.shim)]][asl::shim_ftag(ev.shim)] = now;
        break;
      default:
        break;
    }
  }

  // forward packet at its remote leaf
  void deliver(const Event& ev, int64_t now) {
    const Packet& packet = ev.packet;
    RemoteLeaf& leaf     = remote_[packet.leaf];
    const SkewSetup& skew = setup_.skew;
    switch (asl::shim_kind(ev.shim)) {
      case asl::kShimPair:
        leaf.remote[asl::shim_ftag(ev.shim)]      = asl::shim_fmetric(ev.shim);
        leaf.remote_seen[asl::shim_ftag(ev.shim)] = true;
        pairs_in_++;
        break;
      case asl::kShimStamp:
        if (skew.skew_en)
          leaf.skew.sample(kOurLeaf, skew.class_of(packet.uplink),
                           asl::skew_sample(leaf.clock.stamp(now, skew), asl::shim_payload(ev.shim)),
                           leaf.clock.window(now, skew), now, skew);
        stamps_in_++;
        break;
      case asl::kShimReport:
        leaf.skew.take_report(asl::shim_payload(ev.shim), leaf.clock.window(now, skew), skew);
        break;
      default:
        pairs_none_++;
        break;
    }
    if (!leaf.seen[packet.uplink] || leaf.metric[packet.uplink] != ev.ce) {
      leaf.metric[packet.uplink]  = ev.ce;
      leaf.seen[packet.uplink]    = true;
      leaf.changed[packet.uplink] = true;
    }

    // one-way delay from the decision, by spine and by the leaf's window
    int64_t delay = now - packet.decided;
    int spine     = packet.uplink / kPerSpine;
    if (packet.counted) {
      delay_sum_[spine] += static_cast<double>(delay);
      delay_high_[spine] = std::max(delay_high_[spine], delay);
      delay_count_[spine]++;
    }
    Spread& spread = spread_[packet.leaf];
    uint32_t window = leaf.clock.window(now, skew);
    if (spread.count == 0 || spread.window != window) {
      if (spread.count > 0) spread.last = spread.high - spread.low;
      spread.window = window;
      spread.low = spread.high = delay;
    }
    spread.low  = std::min(spread.low, delay);
    spread.high = std::max(spread.high, delay);
    spread.count++;

    // out of order when an earlier-decided packet of the flow is still on its way
    auto found = order_.find(packet.id.flow);
    if (found == order_.end() || !found->second.open.count(packet.id.number)) {
      lost_track_++;
      return;
    }
    std::set<uint32_t>& open = found->second.open;
    bool late_peer = *open.begin() < packet.id.number;
    open.erase(packet.id.number);
    if (open.empty()) order_.erase(found);
    if (!packet.counted) return;
    in_flight_--;
    delivered_++;
    if (late_peer) out_of_order_++;
  }

  // A remote leaf carries a stamp or its skew report by the payload choice of
  // section 12.3, and otherwise piggybacks a changed entry, else the next
  // entry it knows.
  void reverse_packets(int64_t now) {
    const SkewSetup& skew = setup_.skew;
    while (next_reverse_ <= static_cast<double>(now)) {
      next_reverse_ += exponential(rng_, kReverseRate);
      RemoteLeaf& leaf = remote_[rng_() % kRemoteLeaves];
      uint8_t use      = leaf.skew.next_use(now, skew);
      int pick         = -1;
      if (use == asl::kUseStamp) {
        stamps_out_++;
      } else if (use == asl::kUseReport) {
        reports_out_++;
      } else {
        for (int i = 0; i < kUplinks && pick < 0; i++) {
          int u = (leaf.rr_changed + i) % kUplinks;
          if (leaf.changed[u]) pick = u;
        }
        if (pick >= 0) {
          leaf.changed[pick] = false;
          leaf.rr_changed    = (pick + 1) % kUplinks;
          fb_changed_++;
        } else {
          for (int i = 0; i < kUplinks && pick < 0; i++) {
            int u = (leaf.rr_refresh + i) % kUplinks;
            if (leaf.seen[u]) pick = u;
          }
          if (pick >= 0) {
            leaf.rr_refresh = (pick + 1) % kUplinks;
            fb_refresh_++;
          } else {
            fb_none_++;
          }
        }
      }

      // reverse path: the remote leaf's uplink, then the spine's queue toward
      // us. The leaf takes the uplink whose entry from our feedback is least
      // congested, unreported entries reading 0, ties broken at random.
      uint32_t tag = 0;
      uint8_t best = 8;
      int ties     = 0;
      bool known   = false;
      for (int u = 0; u < kUplinks; u++) {
        uint8_t value = leaf.remote_seen[u] ? leaf.remote[u] : 0;
        known         = known || leaf.remote_seen[u];
        if (value < best) {
          best = value;
          ties = 0;
        }
        if (value == best && rng_() % static_cast<uint64_t>(++ties) == 0) tag = static_cast<uint32_t>(u);
      }
      (known ? reverse_chosen_ : reverse_random_)++;
      int spine     = static_cast<int>(tag) / kPerSpine;
      FluidQueue& q = up_[spine];
      q.advance(now);
      uint8_t mark = static_cast<uint8_t>(mark_of(q.depth));
      q.depth += uniform(rng_) < kReverseLarge ? kMtu : 64;

      uint8_t tag6 = static_cast<uint8_t>(tag);
      uint32_t shim;
      if (use == asl::kUseStamp)
        shim = asl::shim_stamp(leaf.id, tag6, mark, leaf.clock.stamp(now, skew));
      else if (use == asl::kUseReport)
        shim = asl::shim_report(leaf.id, tag6, mark, leaf.skew.carried());
      else if (pick >= 0)
        shim = asl::shim_pair(leaf.id, tag6, mark, static_cast<uint8_t>(pick), leaf.metric[pick]);
      else
        shim = asl::shim_none(leaf.id, tag6, mark);
      Event ev;
      ev.type = kEvArrive;
      ev.shim = shim;
      ev.at   = now + 2 * kHop + static_cast<int64_t>(std::ceil(q.depth / q.cap)) + base_[spine];
      push(ev);
    }
  }

  std::mt19937_64 rng_;
  std::mt19937_64 source_;
  Setup setup_;
  std::array<double, kUplinks> cap_{};
  double total_cap_ = 0;
  double flow_rate_ = 0;

  // source
  std::vector<FlowState> flows_;
  std::vector<uint32_t> free_ids_;
  std::priority_queue<std::pair<int64_t, uint32_t>, std::vector<std::pair<int64_t, uint32_t>>,
                      std::greater<std::pair<int64_t, uint32_t>>>
      schedule_;
  std::array<std::deque<PacketIn>, kLanes> lanes_;
  double next_flow_ = 0;
  uint64_t flows_started_ = 0;
  uint64_t flows_preroll_ = 0;

  // fabric
  std::array<double, kUplinks> free_{};
  std::array<double, kUplinks> queued_{};
  std::array<double, kUplinks> max_queued_{};
  std::array<uint64_t, kUplinks> drops_{};
  std::array<std::array<FluidQueue, kRemoteLeaves>, kSpines> down_{};
  std::array<FluidQueue, kSpines> up_{};
  std::array<RemoteLeaf, kRemoteLeaves> remote_{};
  std::vector<int> leaf_index_;
  std::priority_queue<Event, std::vector<Event>, std::greater<Event>> events_;
  uint64_t seq_ = 0;
  std::array<int64_t, kSpines> base_{};
  std::array<uint64_t, kUplinks> sent_order_{};
  std::array<std::deque<Outgoing>, kUplinks> outgoing_;
  std::array<int64_t, kUplinks> spine_at_{};
  uint64_t held_ = 0;
  std::deque<TxPending> tx_fifo_;
  std::array<std::deque<TxPending>, kLanes> pick_wait_;
  std::array<bool, kLanes> picked_{};
  std::map<std::pair<int64_t, int>, TxPending> in_pick_;
  size_t pick_wait_max_ = 0;
  std::deque<uint32_t> arr_fifo_;
  double next_reverse_ = 0;
  int64_t next_bg_ = 0;

  // descriptors in flight, and the order of each flow's packets
  std::array<std::array<Sent, kLanes>, kRing> sent_{};
  std::unordered_map<uint64_t, FlowOrder> order_;
  std::unordered_map<uint64_t, uint8_t> last_uplink_;
  uint64_t in_flight_ = 0, delivered_ = 0, out_of_order_ = 0, moves_ = 0, lost_track_ = 0;

  // one-way delays and skew
  struct Spread {
    uint32_t window = 0;
    int64_t  low = 0, high = 0, last = -1;
    uint64_t count = 0;
  };
  std::array<Spread, kRemoteLeaves> spread_{};
  std::array<double, kSpines> delay_sum_{};
  std::array<int64_t, kSpines> delay_high_{};
  std::array<uint64_t, kSpines> delay_count_{};
  uint64_t stamps_in_ = 0, stamps_out_ = 0, reports_out_ = 0, stamp_wrong_ = 0;
  uint64_t gap_sum_ = 0, gap_adapted_ = 0;
  uint32_t gap_low_ = ~0u, gap_high_ = 0;
  std::vector<uint32_t> skew_info_;

  // measurement
  int64_t begin_ = -1;
  std::array<uint64_t, kUplinks> placed_{};
  std::array<std::array<uint64_t, 4>, kUplinks> placed_kind_{};
  std::vector<uint64_t> tie_chosen_;
  std::vector<double> tie_expected_;
  std::vector<uint64_t> single_;
  std::array<std::array<int64_t, kUplinks>, kRemoteLeaves> fed_{};
  std::vector<double> age_sum_;
  std::vector<uint64_t> age_stale_;
  std::vector<uint64_t> age_samples_;
  uint64_t offered_ = 0;
  uint64_t window_decisions_ = 0;
  std::array<uint64_t, 8> kinds_{};
  uint64_t nopath_ = 0;
  uint64_t arrivals_ = 0;
  uint64_t fb_changed_ = 0, fb_refresh_ = 0, fb_none_ = 0;
  uint64_t pairs_in_ = 0, pairs_none_ = 0, reverse_chosen_ = 0, reverse_random_ = 0;
  std::array<uint64_t, 8> marks_{};
  std::vector<std::array<uint64_t, 8>> local_samples_;
  std::vector<std::array<uint64_t, 8>> remote_samples_;

  // slots per class over all groups
  int weight_sum_ = 0;
  std::vector<int> class_size_;
  std::vector<int> slot_sum_;
  std::vector<int> slot_low_;
  std::vector<int> slot_high_;
};

const char* build_name(const Env& env) {
  if (env.cong()) return "full";
  return env.flowlet() ? "hash_flowlet" : "hash_only";
}

// -------------------------------------------------------------- fabric run
bool run_fabric(Env& env, const Setup& setup, const char* name, const char* variant) {
  // traffic comes from its own generator so that every build sees the same mix
  uint64_t seed = env.rng() ^ 0x5A17F00Dull;
  auto fabric   = std::make_shared<Fabric>(seed, setup);

  env.reset(4);
  env.run_release();
  fabric->configure(env);

  env.on_decision = [fabric](Env& e, int, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    fabric->place(e, trace, uplink, kind);
  };
  env.traffic = [fabric](Env& e, CycleIn& in) { fabric->step(e, in); };
  env.on_response = [fabric](Env& e, int lane, uint32_t word, const asl::PickTrace*) {
    fabric->respond(e, lane, word);
  };
  fabric->start(env.cycle());
  env.run(setup.warmup);
  fabric->open_window(env.cycle());
  env.run(setup.measure);

  // Traffic runs on until every packet decided in the window has reached its
  // leaf, so that each one's order is known.
  if (setup.order_check) {
    fabric->read_skew_info(env);
    int64_t limit = env.cycle() + kT5DrainMax;
    while (fabric->in_flight() > 0 && env.cycle() < limit) env.run(1000);
  }

  // Picks of the last traffic cycle are settled against the next cycle's
  // acceptance, so the fabric keeps settling while the responses drain.
  env.traffic = [fabric](Env& e, CycleIn&) { fabric->settle_picks(e); };
  env.run(40);
  env.traffic = nullptr;
  env.on_decision = nullptr;
  env.on_response = nullptr;

  fabric->report(env, build_name(env), variant);
  return env.finish(name);
}

}  // namespace

// -------------------------------------------------------------- tests
// SPEED codes are powers of two; the 40% link takes 200G (25%), the largest
// code that does not exceed its capacity.
bool test_t2(Env& env) { return run_fabric(env, t2_setup(2), "t2", nullptr); }

// the rounded-up code, 400G (50%), for comparison
bool test_t2_speed400(Env& env) { return run_fabric(env, t2_setup(1), "t2_speed400", "speed400"); }

// The T2 fabric and flow mix with the group's members at 100G to 800G, SPEED
// codes and weights to match and slots in proportion to weight. The degraded
// link of T2 is kept as an 800G member at 40% (320G), coded 200G as in T2 and
// given weight 3. Above the target the full build fails.
bool test_t2w(Env& env) { return run_fabric(env, t2w_setup(), "t2w", nullptr); }

// T5 takes the adaptive gap, and the two variants keep a fixed gap of 2 us
// and of 200 us with ADAPT_EN clear.
bool test_t5(Env& env) { return run_fabric(env, t5_setup(true, kT5GapUs), "t5", nullptr); }
bool test_t5_gap2(Env& env) { return run_fabric(env, t5_setup(false, kT5ShortGapUs), "t5_gap2", "gap2"); }
bool test_t5_gap200(Env& env) { return run_fabric(env, t5_setup(false, kT5GapUs), "t5_gap200", "gap200"); }

}  // namespace tb
