// ============================================================================
// tb_pick.cpp : directed tests of the to-leaf table and picks
// ============================================================================
#include "tb_pick.h"

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"
#include "tb_plan.h"
#include "verilated_vpi.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

uint32_t tol_arrival_shim(uint16_t leaf, uint8_t tag, uint8_t congestion) {
  return asl::shim_none(leaf, tag, congestion);
}

namespace {

constexpr uint32_t kBitTlDrop = 1u << asl::kIrqTlDrop;

uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

// -------------------------------------------------------------- response fields
struct Answer {
  bool    seen     = false;
  uint8_t kind     = asl::kShimNone;
  uint8_t tag      = 0;
  uint8_t metric   = 0;
  uint32_t word    = 0;
  bool    pair() const { return kind == asl::kShimPair; }
};

Answer decode(uint32_t word) {
  Answer answer;
  answer.seen     = true;
  answer.word     = word;
  answer.kind     = asl::shim_kind(word);
  answer.tag      = asl::shim_ftag(word);
  answer.metric   = asl::shim_fmetric(word);
  return answer;
}

std::string text(const Answer& answer) {
  if (!answer.seen) return "no response";
  return "kind " + std::to_string(answer.kind) + " tag " + std::to_string(answer.tag) +
         " metric " + std::to_string(answer.metric) + " (" + hex(answer.word) + ")";
}

// -------------------------------------------------------------- bench
struct PickBench {
  explicit PickBench(Env& e) : env(e) {}
  Env& env;

  ArrivalPlan arrivals;
  PickPlanMap picks;
  std::map<std::pair<int64_t, int>, Answer> answers;
  std::map<std::pair<int64_t, int>, asl::PickTrace> traces;
  LeafPool leaves;

  void attach() {
    leaves.fill(env, asl::kLeaves);
    env.traffic = [this](Env& e, CycleIn& in) {
      drive_arrivals(arrivals, e.cycle(), in);
      drive_picks(picks, e, e.cycle(), in);
    };
    env.on_response = [this](Env& e, int lane, uint32_t word, const asl::PickTrace* trace) {
      answers[{e.cycle() - asl::kPickLatency, lane}] = decode(word);
      if (trace) traces[{e.cycle() - asl::kPickLatency, lane}] = *trace;
    };
  }

  // a leaf of a given bank, or of any bank, not used before by the test
  uint16_t fresh_leaf(int bank = -1) { return leaves.take(env, bank); }

  void arrive(int64_t c, int lane, uint16_t leaf, uint8_t tag, uint8_t congestion) {
    arrivals[c].push_back({lane, tol_arrival_shim(leaf, tag, congestion)});
  }
  void pick(int64_t c, int lane, uint16_t leaf) { picks[c].push_back({lane, leaf}); }

  Answer answer(int64_t accepted, int lane) const {
    auto found = answers.find({accepted, lane});
    return found == answers.end() ? Answer() : found->second;
  }

  const asl::PickTrace* trace(int64_t accepted, int lane) const {
    auto found = traces.find({accepted, lane});
    return found == traces.end() ? nullptr : &found->second;
  }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  uint32_t counter(int index) { return env.apb_read(counter_addr(index)); }
};

void start(Env& env, PickBench& bench) {
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  env.apb_write(reg::kLeafId, env.rand_below(1024));
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  bench.attach();
}

std::string where(const char* test, int trial) {
  return std::string(test) + " trial " + std::to_string(trial);
}

}  // namespace

// -------------------------------------------------------------- DR5
// A pick reports entry e as changed, and an arrival rewrites e from one
// cycle before to five cycles after the pick. The arrival's value must be
// the next report of e, whether the following picks come in every cycle or
// long after.
bool test_pick_dr5(Env& env) {
  PickBench bench(env);
  start(env, bench);
  int trial = 0;
  for (int mode = 0; mode < 2; mode++) {
    for (int offset = -1; offset <= 5; offset++, trial++) {
      uint16_t leaf = bench.fresh_leaf();
      uint8_t e     = static_cast<uint8_t>(env.rand_below(kUplinks));
      uint8_t old_value = static_cast<uint8_t>(env.rand_below(8));
      uint8_t new_value = static_cast<uint8_t>((old_value + 1 + env.rand_below(7)) & 7);
      int lane      = static_cast<int>(env.rand_below(kLanes));
      uint32_t changed_before = bench.counter(asl::kCntPickChanged);

      int64_t base = env.cycle() + 4;
      int64_t a    = base + 12;
      bench.arrive(base, static_cast<int>(env.rand_below(kLanes)), leaf, e, old_value);
      bench.pick(a, lane, leaf);
      bench.arrive(a + offset, static_cast<int>(env.rand_below(kLanes)), leaf, e, new_value);
      std::vector<int64_t> follow;
      if (mode == 0)
        follow.push_back(a + 30);
      else
        for (int k = 1; k <= 12; k++) follow.push_back(a + k);
      for (int64_t c : follow) bench.pick(c, lane, leaf);
      bench.run_until(follow.back() + asl::kPickLatency + 10);

      std::string name = where("pick_dr5", trial) + " (offset " + std::to_string(offset) +
                         (mode ? ", picks every cycle)" : ", one later pick)");
      Answer first = bench.answer(a, lane);
      if (!first.pair() || first.tag != e || first.metric != old_value)
        env.fail(name + ": first pick " + text(first) + ", expected tag " + std::to_string(e) +
                 " metric " + std::to_string(old_value));
      bool reported = false;
      for (int64_t c : follow) {
        Answer next = bench.answer(c, lane);
        if (!next.seen) env.fail(name + ": no response to the pick of cycle " + std::to_string(c));
        if (!next.pair() || next.tag != e) continue;
        if (next.metric != new_value)
          env.fail(name + ": next report of tag " + std::to_string(e) + " (pick of cycle " +
                   std::to_string(c) + ") " + text(next) + ", expected metric " +
                   std::to_string(new_value));
        reported = true;
        break;
      }
      if (!reported)
        env.fail(name + ": the arrival's value was never reported, the change bit was lost");
      uint32_t changed = bench.counter(asl::kCntPickChanged) - changed_before;
      if (changed != 2)
        env.fail(name + ": PICK_CHANGED grew by " + std::to_string(changed) + ", expected 2");
    }
  }
  printf("pick_dr5: %d trials\n", trial);
  return env.finish("pick_dr5");
}

// -------------------------------------------------------------- R2.6
// Four arrivals to one column macro in one cycle keep the last of them
// waiting for up to four cycles. A pick of its leaf that reads the entry
// meanwhile reports the old value, and its clear must leave the waiting
// arrival's change bit set.
bool test_pick_queued(Env& env) {
  PickBench bench(env);
  start(env, bench);
  int trial = 0;
  for (int position = 0; position < kLanes; position++) {
    for (int delay = -3; delay <= 6; delay++, trial++) {
      uint16_t leaf = bench.fresh_leaf();
      int bank      = leaf & 7;
      uint8_t e     = static_cast<uint8_t>(env.rand_below(kUplinks));
      int column    = e >> 3;
      uint8_t old_value = static_cast<uint8_t>(env.rand_below(8));
      uint8_t new_value = static_cast<uint8_t>((old_value + 1 + env.rand_below(7)) & 7);

      int64_t base = env.cycle() + 4;
      int64_t x    = base + 12;
      bench.arrive(base, 0, leaf, e, old_value);
      for (int lane = 0; lane < kLanes; lane++) {
        if (lane == position) {
          bench.arrive(x, lane, leaf, e, new_value);
        } else {
          uint16_t other = bench.fresh_leaf(bank);
          bench.arrive(x, lane, other, static_cast<uint8_t>(column * 8 + env.rand_below(8)),
                       static_cast<uint8_t>(env.rand_below(8)));
        }
      }
      int64_t a = x + delay;
      int64_t later = x + 40;
      bench.pick(a, 0, leaf);
      bench.pick(later, 1, leaf);
      bench.run_until(later + asl::kPickLatency + 4);

      // The writes enter the queue in x+1 after its drain, so the entry
      // reaches the macro in x+2+position and is seen by reads after that.
      std::string name = where("pick_queued", trial) + " (arrival " + std::to_string(position) +
                         " of 4 in cycle " + std::to_string(x) + ", pick in " + std::to_string(a) + ")";
      bool sees = a + 1 > x + 2 + position;
      Answer first = bench.answer(a, 0);
      uint8_t want = sees ? new_value : old_value;
      if (!first.pair() || first.tag != e || first.metric != want)
        env.fail(name + ": pick " + text(first) + ", expected tag " + std::to_string(e) + " metric " +
                 std::to_string(want));
      Answer last = bench.answer(later, 1);
      if (!sees && (!last.pair() || last.tag != e || last.metric != new_value))
        env.fail(name + ": later pick " + text(last) + ", expected the queued arrival's change: tag " +
                 std::to_string(e) + " metric " + std::to_string(new_value));
      if (sees && (!last.pair() || last.tag != ((e + 1) & 0x3F)))
        env.fail(name + ": later pick " + text(last) + ", expected a refresh of tag " +
                 std::to_string((e + 1) & 0x3F));
    }
  }
  printf("pick_queued: %d trials\n", trial);
  return env.finish("pick_queued");
}

// -------------------------------------------------------------- queue fill
// Four new writes a cycle to one column macro, one of them sometimes to the
// entry of a lower lane in the same cycle. The drops are counted against a
// queue of four that drains one write a cycle (section 8.6).
bool test_pick_queue_fill(Env& env) {
  PickBench bench(env);
  start(env, bench);
  env.apb_write(reg::kIrqEnable, kBitTlDrop);
  uint32_t drops_before = bench.counter(asl::kCntTlDrop);
  if (env.apb_read(reg::kIrqStatus) & kBitTlDrop) env.fail("TL_DROP interrupt set before any drop");

  const int bank   = static_cast<int>(env.rand_below(8));
  const int column = static_cast<int>(env.rand_below(8));
  std::vector<uint16_t> leaves;
  for (int i = 0; i < 40; i++) leaves.push_back(bench.fresh_leaf(bank));

  // the writes, and the same writes through a queue of four
  std::deque<std::pair<uint16_t, uint8_t>> queue;
  uint32_t drops = 0, merges = 0;
  int written     = 0;
  std::set<std::pair<uint16_t, uint8_t>> used;
  int64_t x = env.cycle() + 4;
  const int cycles = 24;
  for (int k = 0; k < cycles; k++) {
    if (!queue.empty()) queue.pop_front();

    // Every fourth cycle carries two writes to one entry, and the cycle
    // after it rewrites the newest waiting entry.
    std::vector<std::pair<uint16_t, uint8_t>> writes;
    std::pair<uint16_t, uint8_t> newest{0, 0};
    if (!queue.empty()) newest = queue.back();
    for (int lane = 0; lane < kLanes; lane++) {
      std::pair<uint16_t, uint8_t> entry;
      if (k % 4 == 3 && lane < 2) {
        writes.push_back({0, 0});
        continue;
      }
      if (lane == 3 && k % 4 == 3) {
        entry = writes[2];
      } else if (lane == 0 && k % 4 == 0 && !queue.empty()) {
        entry = newest;
      } else {
        do {
          entry = {leaves[env.rand_below(static_cast<uint32_t>(leaves.size()))],
                   static_cast<uint8_t>(column * 8 + env.rand_below(8))};
        } while (used.count(entry));
        used.insert(entry);
      }
      writes.push_back(entry);
      written++;
      bench.arrive(x + k, lane, entry.first, entry.second, static_cast<uint8_t>(env.rand_below(8)));
      if (std::find(queue.begin(), queue.end(), entry) != queue.end())
        merges++;
      else if (queue.size() < 4)
        queue.push_back(entry);
      else
        drops++;
    }
  }
  bench.run_until(x + cycles + 20);
  uint32_t counted = bench.counter(asl::kCntTlDrop) - drops_before;
  printf("pick_queue_fill: bank %d column %d, %d writes in %d cycles, %u merged, %u dropped\n", bank,
         column, written, cycles, merges, drops);
  if (counted != drops)
    env.fail("TL_DROP grew by " + std::to_string(counted) + ", expected " + std::to_string(drops));
  if (!(env.apb_read(reg::kIrqStatus) & kBitTlDrop)) env.fail("IRQ_STATUS.TL_DROP clear after drops");

  // every row of the filled macro read back through picks
  int64_t c = env.cycle() + 4;
  for (uint16_t leaf : leaves)
    for (int i = 0; i < 3; i++) bench.pick(c++, 0, leaf);
  bench.run_until(c + 10);

  // picks of the macro's own leaves hold its queue with their clears
  env.apb_write(reg::kIrqStatus, kBitTlDrop);
  x = env.cycle() + 4;
  for (int k = 0; k < 40; k++) {
    for (int lane = 0; lane < kLanes; lane++)
      if (env.chance(0.8))
        bench.arrive(x + k, lane, leaves[env.rand_below(static_cast<uint32_t>(leaves.size()))],
                     static_cast<uint8_t>(column * 8 + env.rand_below(8)), static_cast<uint8_t>(env.rand_below(8)));
    uint16_t leaf = leaves[env.rand_below(static_cast<uint32_t>(leaves.size()))];
    for (int lane = 0; lane < kLanes; lane++)
      if (env.chance(0.5)) bench.pick(x + k, lane, leaf);
  }
  bench.run_until(x + 60);
  printf("pick_queue_fill: TL_DROP %u after the second phase\n", bench.counter(asl::kCntTlDrop));
  return env.finish("pick_queue_fill");
}

// -------------------------------------------------------------- four lanes
// All four lanes pick one leaf in one cycle and again one or five cycles
// later. The expected tags follow section 8.7 from the known changed set
// and pointer: changed entries in order from the pointer, then refreshes.
bool test_pick_four(Env& env) {
  PickBench bench(env);
  start(env, bench);
  int trial = 0;
  for (; trial < 48; trial++) {
    uint16_t leaf = bench.fresh_leaf();
    int64_t c     = env.cycle() + 4;

    // refreshes of an empty row move the pointer from 0
    int moves = static_cast<int>(env.rand_below(4));
    if (trial % 6 == 5) moves = 62 + static_cast<int>(env.rand_below(2));
    int pointer = 0;
    for (int i = 0; i < moves; i++, c += 2) bench.pick(c, static_cast<int>(env.rand_below(kLanes)), leaf);
    pointer = moves & 0x3F;

    // changed entries
    int count = static_cast<int>(env.rand_below(10));
    std::map<uint8_t, uint8_t> metric;
    c += 8;
    for (int i = 0; i < count; i++) {
      uint8_t tag;
      do {
        tag = static_cast<uint8_t>(env.rand_below(kUplinks));
      } while (metric.count(tag));
      metric[tag] = static_cast<uint8_t>(env.rand_below(8));
      bench.arrive(c + i / kLanes, i % kLanes, leaf, tag, metric[tag]);
    }
    c += 12;

    int64_t a      = c;
    int64_t second = a + (trial % 2 ? 1 : 5);
    for (int lane = 0; lane < kLanes; lane++) {
      bench.pick(a, lane, leaf);
      bench.pick(second, lane, leaf);
    }
    bench.run_until(second + asl::kPickLatency + 4);

    // changed tags in cyclic order from the pointer, then refreshes from the last taken
    std::vector<uint8_t> order;
    for (const auto& entry : metric) order.push_back(entry.first);
    std::sort(order.begin(), order.end(), [pointer](uint8_t l, uint8_t r) {
      return ((l - pointer) & 0x3F) < ((r - pointer) & 0x3F);
    });
    size_t next = 0;
    int position = pointer;
    for (int64_t cycle : {a, second}) {
      for (int lane = 0; lane < kLanes; lane++) {
        uint8_t tag;
        if (next < order.size()) {
          tag = order[next++];
        } else {
          tag = static_cast<uint8_t>(position);
        }
        position = (tag + 1) & 0x3F;
        uint8_t want = metric.count(tag) ? metric[tag] : 0;
        Answer got   = bench.answer(cycle, lane);
        if (!got.pair() || got.tag != tag || got.metric != want)
          env.fail(where("pick_four", trial) + " cycle " + std::to_string(cycle - a) + " lane " +
                   std::to_string(lane) + ": " + text(got) + ", expected tag " + std::to_string(tag) +
                   " metric " + std::to_string(want) + " (pointer " + std::to_string(pointer) + ", " +
                   std::to_string(count) + " changed)");
      }
    }
  }

  // other leaves of the same bank on some lanes: pick_ready and the
  // responses are checked against the model
  for (int round = 0; round < 64; round++) {
    int bank = static_cast<int>(env.rand_below(8));
    uint16_t one = bench.fresh_leaf(bank), two = bench.fresh_leaf(bank);
    int64_t c = env.cycle() + 4;
    for (int i = 0; i < 6; i++) bench.arrive(c, i % kLanes, i < 3 ? one : two, static_cast<uint8_t>(env.rand_below(64)), 5);
    c += 10;
    for (int k = 0; k < 4; k++)
      for (int lane = 0; lane < kLanes; lane++) bench.pick(c + k, lane, env.chance(0.5) ? one : two);
    bench.run_until(c + 14);
  }
  printf("pick_four: %d trials of four lanes on one leaf, 64 rounds of two leaves of one bank\n", trial);
  return env.finish("pick_four");
}

// -------------------------------------------------------------- init window
// Picks of one leaf in every cycle across a flush. Reads in F+8 to F+135
// answer without feedback, and from F+136 the row reads as zero with the
// pointer at 0, so the picks refresh tags 0, 1, 2 and so on.
bool test_pick_init(Env& env) {
  PickBench bench(env);
  start(env, bench);
  for (int trial = 0; trial < 3; trial++) {
    uint16_t leaf = bench.fresh_leaf();
    int64_t c     = env.cycle() + 4;
    for (int i = 0; i < 12; i++)
      bench.arrive(c + i / kLanes, i % kLanes, leaf, static_cast<uint8_t>(env.rand_below(64)),
                   static_cast<uint8_t>(1 + env.rand_below(7)));
    bench.run_until(c + 10);

    // picks every cycle from a few cycles before the flush
    int64_t from = env.cycle() + 2 + trial;
    for (int64_t p = from; p < from + 400; p++) bench.pick(p, 0, leaf);
    bench.run_until(from + 4);
    if (!env.flush()) env.fail("flush refused");
    int64_t f = env.cycle();  // the init starts in the cycle after the write

    // arrivals inside the discard window and one after it
    uint8_t late_tag = static_cast<uint8_t>(20 + env.rand_below(30));
    bench.arrive(f + 20, 1, leaf, static_cast<uint8_t>(env.rand_below(64)), 7);
    bench.arrive(f + 134, 2, leaf, static_cast<uint8_t>(env.rand_below(64)), 7);
    bench.arrive(f + 140, 3, leaf, late_tag, 6);
    bench.run_until(from + 400 + asl::kPickLatency + 4);

    std::string name = where("pick_init", trial);
    for (int64_t p = f + 7; p <= f + 134; p++) {
      Answer got = bench.answer(p, 0);
      if (!got.seen || got.kind != asl::kShimNone)
        env.fail(name + ": pick of cycle F+" + std::to_string(p - f) + " reading in the clear window: " +
                 text(got) + ", expected kind none");
    }
    int expect_tag = 0;
    for (int64_t p = f + 135; p < from + 400; p++) {
      Answer got = bench.answer(p, 0);
      if (got.pair() && got.tag == late_tag && got.metric == 6 && p > f + 140) {
        expect_tag = (late_tag + 1) & 0x3F;
        continue;
      }
      if (!got.pair() || got.tag != expect_tag || got.metric != 0) {
        env.fail(name + ": pick of cycle F+" + std::to_string(p - f) + " " + text(got) +
                 ", expected a refresh of tag " + std::to_string(expect_tag) + " with metric 0");
        break;
      }
      expect_tag = (expect_tag + 1) & 0x3F;
    }
    env.wait_init_done();
  }
  return env.finish("pick_init");
}

// -------------------------------------------------------------- refresh after clear
// Changed picks clear entries of two leaves in every bank, with metrics of
// both parities, and refresh picks then take every entry of those rows
// again. A refresh read of a cleared entry in a+5 or later sees the word
// that the clear wrote in a+4, so a wrong clear parity shows there as
// kind none, TL_PERR and its interrupt (section 8.6 and 8.7).
namespace {

constexpr uint32_t kBitTlPerr = 1u << asl::kIrqTlPerr;
constexpr int kClearSeen = 4;  // a pick accepted this late after a clear's pick reads the cleared word

enum class Order { kOneLane, kFourLanes, kSameBank, kMixed };

const char* order_name(Order order) {
  switch (order) {
    case Order::kOneLane: return "one lane a row in every cycle";
    case Order::kFourLanes: return "four lanes on one row";
    case Order::kSameBank: return "two rows of one bank in turn";
    default: return "mixed rows and lanes";
  }
}

bool odd(uint8_t metric) { return __builtin_popcount(metric & 7u) & 1; }

struct Row {
  uint16_t leaf   = 0;
  int      clears = 0;
  int      left   = 0;
};

struct Request {
  int64_t  cycle;
  int      lane;
  uint16_t leaf;
};

struct Clear {
  int64_t accepted;
  int     lane;
  uint8_t metric;
  bool    refreshed = false;
};

struct RefreshBench {
  using Entries = std::vector<std::pair<uint8_t, uint8_t>>;  // tag and metric

  explicit RefreshBench(Env& e) : env(e), picks(e) {}
  Env& env;
  PickBench picks;
  std::vector<Request> requests;
  vpiHandle irq_pin = nullptr;
  bool model_irq_before = false;
  int irq_faults = 0;

  // coverage of the clears over the whole test
  int cleared_odd = 0, cleared_even = 0, refreshed = 0;
  int pairs_differ = 0, pairs_same = 0, shared_cycles = 0;
  std::set<int> lanes, banks;

  // after start(), which attaches the pick bench
  void attach() {
    irq_pin = vpi_handle_by_name(const_cast<PLI_BYTE8*>("TOP.asl_top.irq"), nullptr);
    if (!irq_pin) env.fail("no VPI access to TOP.asl_top.irq");
    Env::Traffic drive = env.traffic;
    env.traffic = [this, drive](Env& e, CycleIn& in) {
      drive(e, in);
      sample_irq();
    };
  }

  // The pin must equal the model's IRQ_STATUS and IRQ_ENABLE of this or the
  // previous cycle, which leaves the model's own update order out of it.
  void sample_irq() {
    if (!irq_pin || env.cycle() < 0) return;
    s_vpi_value data;
    data.format = vpiIntVal;
    vpi_get_value(irq_pin, &data);
    bool pin = data.value.integer & 1;
    const asl::Model& model = env.model();
    bool now = (model.reg_value(reg::kIrqStatus) & model.reg_value(reg::kIrqEnable) & 0x7FF) != 0;
    if (pin != now && pin != model_irq_before && irq_faults++ < 4)
      env.fail("pick_refresh: irq " + std::to_string(pin) + ", model IRQ_STATUS " +
               hex(model.reg_value(reg::kIrqStatus)) + " with IRQ_ENABLE " +
               hex(model.reg_value(reg::kIrqEnable)));
    model_irq_before = now;
  }

  void pick(int64_t c, int lane, uint16_t leaf) {
    picks.pick(c, lane, leaf);
    requests.push_back(Request{c, lane, leaf});
  }

  std::vector<int> random_lanes(int count) {
    std::vector<int> order{0, 1, 2, 3};
    std::shuffle(order.begin(), order.end(), env.rng);
    order.resize(static_cast<size_t>(count));
    std::sort(order.begin(), order.end());
    return order;
  }

  // picks of every row's left count from cycle c; returns the first free cycle
  int64_t schedule(std::vector<Row>& rows, Order order, int64_t c) {
    if (order == Order::kOneLane) {
      // groups of up to four rows of different banks, one lane each
      std::vector<Row*> waiting;
      for (Row& row : rows) waiting.push_back(&row);
      int turn = static_cast<int>(env.rand_below(kLanes));
      while (!waiting.empty()) {
        std::vector<Row*> group;
        std::set<int> used;
        for (auto it = waiting.begin(); it != waiting.end() && group.size() < kLanes;) {
          if (used.insert((*it)->leaf & 7).second) {
            group.push_back(*it);
            it = waiting.erase(it);
          } else {
            ++it;
          }
        }
        bool busy = true;
        for (; busy; c++) {
          busy = false;
          for (size_t i = 0; i < group.size(); i++) {
            if (group[i]->left == 0) continue;
            pick(c, static_cast<int>((i + static_cast<size_t>(turn)) % kLanes), group[i]->leaf);
            group[i]->left--;
            busy = true;
          }
        }
        turn++;
        c += env.rand_below(3);
      }
    } else if (order == Order::kFourLanes) {
      for (Row& row : rows) {
        for (; row.left > 0; c++) {
          int count = std::min(row.left, kLanes);
          for (int lane : random_lanes(count)) pick(c, lane, row.leaf);
          row.left -= count;
        }
      }
    } else if (order == Order::kSameBank) {
      // rows of one bank alternate cycle by cycle
      for (int bank = 0; bank < 8; bank++) {
        std::vector<Row*> pair;
        for (Row& row : rows)
          if ((row.leaf & 7) == bank) pair.push_back(&row);
        for (size_t turn = 0;; turn++) {
          std::vector<Row*> open;
          for (Row* row : pair)
            if (row->left > 0) open.push_back(row);
          if (open.empty()) break;
          Row* row  = open[turn % open.size()];
          int most  = std::min(row->left, kLanes);
          int count = 1 + static_cast<int>(env.rand_below(static_cast<uint32_t>(most)));
          for (int lane : random_lanes(count)) pick(c, lane, row->leaf);
          row->left -= count;
          c++;
        }
      }
    } else {
      // random rows on random lanes, one row a bank in each cycle
      for (;; c++) {
        std::vector<Row*> open;
        for (Row& row : rows)
          if (row.left > 0) open.push_back(&row);
        if (open.empty()) break;
        if (env.chance(0.1)) continue;
        std::map<int, Row*> taken;
        for (int lane = 0; lane < kLanes; lane++) {
          if (!env.chance(0.85)) continue;
          Row* row  = open[env.rand_below(static_cast<uint32_t>(open.size()))];
          auto bank = taken.find(row->leaf & 7);
          if (bank != taken.end()) row = bank->second;
          if (row->left == 0) continue;
          taken[row->leaf & 7] = row;
          pick(c, lane, row->leaf);
          row->left--;
        }
      }
    }
    return c;
  }

  // changed entries of a fresh row, metrics laid out by parity in pick order
  void fill(Row& row, Entries& entries) {
    static const uint8_t kOdd[4]  = {1, 2, 4, 7};
    static const uint8_t kEven[4] = {0, 3, 5, 6};
    int count = 4 + static_cast<int>(env.rand_below(13));
    std::set<uint8_t> tags;
    while (static_cast<int>(tags.size()) < count) tags.insert(static_cast<uint8_t>(env.rand_below(kUplinks)));
    std::vector<uint8_t> order(tags.begin(), tags.end());
    int pointer = env.model().tol_pointer(row.leaf);
    std::sort(order.begin(), order.end(), [pointer](uint8_t l, uint8_t r) {
      return ((l - pointer) & 0x3F) < ((r - pointer) & 0x3F);
    });

    // parity alternating pick by pick, in blocks of four, or at random
    int layout = static_cast<int>(env.rand_below(3));
    bool first = env.chance(0.5);
    for (size_t i = 0; i < order.size(); i++) {
      bool want_odd = layout == 0   ? (first ^ (i & 1))
                      : layout == 1 ? (first ^ ((i / 4) & 1))
                                    : env.chance(0.5);
      uint8_t metric = want_odd ? kOdd[env.rand_below(4)] : kEven[env.rand_below(4)];
      entries.push_back({order[i], metric});
    }
    row.clears = count;
  }

  // arrivals one per queue in each cycle; returns the first free cycle
  int64_t write(const std::vector<Row>& rows, const std::vector<Entries>& entries, int64_t c) {
    struct Pending {
      uint16_t leaf;
      uint8_t  tag;
      uint8_t  metric;
    };
    std::vector<Pending> pending;
    for (size_t r = 0; r < rows.size(); r++)
      for (const auto& entry : entries[r])
        pending.push_back(Pending{rows[r].leaf, entry.first, entry.second});
    std::shuffle(pending.begin(), pending.end(), env.rng);
    for (; !pending.empty(); c++) {
      std::set<int> queues;
      int lane = 0;
      for (auto it = pending.begin(); it != pending.end() && lane < kLanes;) {
        int queue = (it->leaf & 7) * 8 + (it->tag >> 3);
        if (queues.insert(queue).second) {
          picks.arrive(c, lane++, it->leaf, it->tag, it->metric);
          it = pending.erase(it);
        } else {
          ++it;
        }
      }
    }
    return c;
  }

  // every response of the round against the model, and the cleared entries
  // refreshed from the cleared word
  void check(int round, const std::vector<Row>& rows, uint32_t* changed, uint32_t* refreshes) {
    std::sort(requests.begin(), requests.end(), [](const Request& l, const Request& r) {
      return l.cycle != r.cycle ? l.cycle < r.cycle : l.lane < r.lane;
    });
    std::map<std::pair<uint16_t, uint8_t>, Clear> cleared;
    std::map<int, std::map<int64_t, uint8_t>> lane_clears;
    std::map<int64_t, int> per_cycle;
    std::map<uint16_t, int> per_row;
    std::string name = "pick_refresh round " + std::to_string(round);

    for (const Request& request : requests) {
      std::string pick = "pick of leaf " + std::to_string(request.leaf) + " on lane " +
                         std::to_string(request.lane) + " in cycle " + std::to_string(request.cycle);
      Answer got = picks.answer(request.cycle, request.lane);
      const asl::PickTrace* trace = picks.trace(request.cycle, request.lane);
      if (!got.seen || !trace) {
        env.fail(name + ": no response to the " + pick);
        continue;
      }
      if (trace->leaf != request.leaf || !trace->read_valid || trace->bad) {
        env.fail(name + ": model " + asl::describe(*trace) + " for the " + pick);
        continue;
      }
      std::string want = "model kind pair tag " + std::to_string(trace->tag) + " metric " +
                         std::to_string(trace->metric);
      bool good = got.pair() && got.tag == trace->tag && got.metric == trace->metric;

      if (trace->changed) {
        (*changed)++;
        per_row[request.leaf]++;
        if (!trace->cleared) {
          env.fail(name + ": the clear of the " + pick + " did not write: " + asl::describe(*trace));
          continue;
        }
        cleared[{request.leaf, trace->tag}] = Clear{request.cycle, request.lane, trace->metric};
        lane_clears[request.lane][request.cycle] = trace->metric;
        per_cycle[request.cycle]++;
        (odd(trace->metric) ? cleared_odd : cleared_even)++;
        lanes.insert(request.lane);
        banks.insert(request.leaf & 7);
        if (!good) env.fail(name + ": changed " + pick + " answered " + text(got) + ", " + want);
        continue;
      }

      (*refreshes)++;
      auto found = cleared.find({request.leaf, trace->tag});
      if (found == cleared.end() || request.cycle < found->second.accepted + kClearSeen) {
        if (!good) env.fail(name + ": refresh " + pick + " answered " + text(got) + ", " + want);
        continue;
      }
      Clear& clear = found->second;
      if (!clear.refreshed) refreshed++;
      clear.refreshed = true;
      if (!good || trace->metric != clear.metric)
        env.fail(name + ": refresh " + pick + " of tag " + std::to_string(trace->tag) + ", cleared by lane " +
                 std::to_string(clear.lane) + " in cycle " + std::to_string(clear.accepted) + " with " +
                 (odd(clear.metric) ? "odd" : "even") + " metric " + std::to_string(clear.metric) +
                 ", answered " + text(got) + ", " + want);
    }

    for (const Row& row : rows)
      if (per_row[row.leaf] != row.clears)
        env.fail(name + ": leaf " + std::to_string(row.leaf) + " had " + std::to_string(per_row[row.leaf]) +
                 " changed picks, expected " + std::to_string(row.clears));
    for (const auto& entry : cleared)
      if (!entry.second.refreshed)
        env.fail(name + ": leaf " + std::to_string(entry.first.first) + " tag " +
                 std::to_string(entry.first.second) + " cleared in cycle " +
                 std::to_string(entry.second.accepted) + " was never refreshed after its clear");
    for (const auto& lane : lane_clears)
      for (const auto& one : lane.second) {
        auto next = lane.second.find(one.first + 1);
        if (next == lane.second.end()) continue;
        (odd(one.second) != odd(next->second) ? pairs_differ : pairs_same)++;
      }
    for (const auto& cycle : per_cycle)
      if (cycle.second > 1) shared_cycles++;
    requests.clear();
  }
};

}  // namespace

bool test_pick_refresh(Env& env) {
  if (!env.cong()) {
    env.fail("pick_refresh needs the full build");
    return env.finish("pick_refresh");
  }
  RefreshBench bench(env);
  start(env, bench.picks);
  bench.attach();
  env.apb_write(reg::kIrqEnable, kBitTlPerr);

  const Order orders[] = {Order::kOneLane, Order::kFourLanes, Order::kSameBank, Order::kMixed};
  int round = 0;
  for (int pass = 0; pass < 3; pass++) {
    for (Order order : orders) {
      // Pass 0 refreshes after a pause, the others run the refreshes straight
      // on from the clears. Eighty picks past the clears reach every cleared
      // entry at least once after its clear even when an early refresh fell
      // inside the forwarding window.
      bool pause = pass == 0;
      std::vector<Row> rows;
      std::vector<RefreshBench::Entries> entries;
      for (int bank = 0; bank < 8; bank++)
        for (int i = 0; i < 2; i++) rows.push_back(Row{bench.picks.fresh_leaf(bank), 0, 0});
      std::shuffle(rows.begin(), rows.end(), env.rng);
      entries.resize(rows.size());
      for (size_t r = 0; r < rows.size(); r++) bench.fill(rows[r], entries[r]);

      // counters read before and after the round
      struct Count {
        int      index;
        uint32_t read;
        uint32_t model;
      };
      const asl::Model& model = env.model();
      std::vector<Count> counts;
      for (int index : {asl::kCntTlPerr, asl::kCntPickChanged, asl::kCntPickRefresh, asl::kCntTlDrop})
        counts.push_back(Count{index, bench.picks.counter(index), model.counter(index)});

      int64_t c = bench.write(rows, entries, env.cycle() + 4) + 12;
      for (Row& row : rows) row.left = pause ? row.clears : row.clears + 80;
      c = bench.schedule(rows, order, c);
      if (pause) {
        c += 20 + env.rand_below(40);
        for (Row& row : rows) row.left = kUplinks;
        c = bench.schedule(rows, orders[env.rand_below(4)], c);
      }
      bench.picks.run_until(c + asl::kPickLatency + 24);

      uint32_t changed = 0, refreshes = 0;
      bench.check(round, rows, &changed, &refreshes);

      // counters and interrupt status against the model
      std::string name = "pick_refresh round " + std::to_string(round) + " (" + order_name(order) +
                         (pause ? ", refreshes after a pause)" : ", refreshes straight on)");
      for (const Count& count : counts) {
        uint32_t grown = bench.picks.counter(count.index) - count.read;
        uint32_t model_grown = model.counter(count.index) - count.model;
        uint32_t want = count.index == asl::kCntPickChanged   ? changed
                        : count.index == asl::kCntPickRefresh ? refreshes
                                                              : 0;
        if (grown != model_grown || model_grown != want)
          env.fail(name + ": " + asl::counter_name(count.index) + " grew by " + std::to_string(grown) +
                   ", model by " + std::to_string(model_grown) + ", expected " + std::to_string(want));
      }
      uint32_t status = env.apb_read(reg::kIrqStatus);
      uint32_t model_status = model.reg_value(reg::kIrqStatus);
      if ((status & kBitTlPerr) || (model_status & kBitTlPerr))
        env.fail(name + ": IRQ_STATUS " + hex(status) + ", model " + hex(model_status) + ", TL_PERR set");

      // A set TL_PERR bit is cleared so that the next round is judged on its own.
      if (status & kBitTlPerr) env.apb_write(reg::kIrqStatus, kBitTlPerr);
      printf("pick_refresh round %d (%s): %zu rows, %u changed picks, %u refresh picks\n", round,
             order_name(order), rows.size(), changed, refreshes);
      round++;
    }
  }

  // the stimulus must have reached every case it is written for
  printf("pick_refresh: %d clears (%d odd metric, %d even), %d refreshed after the clear, lane pairs in "
         "consecutive cycles %d of differing parity and %d of equal parity, %d cycles with two or more "
         "clears, %zu lanes, %zu banks\n",
         bench.cleared_odd + bench.cleared_even, bench.cleared_odd, bench.cleared_even, bench.refreshed,
         bench.pairs_differ, bench.pairs_same, bench.shared_cycles, bench.lanes.size(), bench.banks.size());
  if (bench.cleared_odd == 0 || bench.cleared_even == 0 || bench.pairs_differ == 0 || bench.pairs_same == 0 ||
      bench.shared_cycles == 0 || bench.lanes.size() != kLanes || bench.banks.size() != 8 ||
      bench.refreshed != bench.cleared_odd + bench.cleared_even)
    env.fail("pick_refresh: the stimulus missed a case it is written for");
  env.traffic = nullptr;
  return env.finish("pick_refresh");
}

}  // namespace tb
