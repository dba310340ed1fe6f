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

#include "tb_env.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

uint32_t tol_arrival_shim(uint16_t leaf, uint8_t tag, uint8_t congestion) {
  return (1u << 29) | (static_cast<uint32_t>(leaf & 0x3FF) << 19) |
         (static_cast<uint32_t>(congestion & 7) << 6) | (tag & 0x3Fu);
}

namespace {

constexpr uint32_t kBitTlDrop = 1u << asl::kIrqTlDrop;

uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

// -------------------------------------------------------------- response fields
struct Answer {
  bool    seen     = false;
  bool    feedback = false;
  uint8_t tag      = 0;
  uint8_t metric   = 0;
  uint32_t word    = 0;
};

Answer decode(uint32_t word) {
  Answer answer;
  answer.seen     = true;
  answer.word     = word;
  answer.feedback = (word >> 9) & 1;
  answer.tag      = static_cast<uint8_t>((word >> 10) & 0x3F);
  answer.metric   = static_cast<uint8_t>((word >> 16) & 7);
  return answer;
}

std::string text(const Answer& answer) {
  if (!answer.seen) return "no response";
  return "feedback " + std::to_string(answer.feedback) + " tag " + std::to_string(answer.tag) +
         " metric " + std::to_string(answer.metric) + " (" + hex(answer.word) + ")";
}

// -------------------------------------------------------------- bench
struct PickBench {
  explicit PickBench(Env& e) : env(e) {}
  Env& env;

  std::map<int64_t, std::vector<std::pair<int, uint32_t>>> arrivals;
  std::map<int64_t, std::vector<std::pair<int, uint16_t>>> picks;
  std::map<std::pair<int64_t, int>, Answer> answers;
  std::vector<uint16_t> free_leaves;

  void attach() {
    for (int leaf = 0; leaf < asl::kLeaves; leaf++) free_leaves.push_back(static_cast<uint16_t>(leaf));
    std::shuffle(free_leaves.begin(), free_leaves.end(), env.rng);
    env.traffic = [this](Env& e, CycleIn& in) {
      auto arrival = arrivals.find(e.cycle());
      if (arrival != arrivals.end()) {
        for (const auto& one : arrival->second) {
          in.arr[one.first].valid = true;
          in.arr[one.first].shim  = one.second;
        }
        arrivals.erase(arrival);
      }
      auto pick = picks.find(e.cycle());
      if (pick != picks.end()) {
        for (const auto& one : pick->second) {
          in.pick[one.first].valid  = true;
          in.pick[one.first].leaf   = one.second;
          in.pick[one.first].uplink = static_cast<uint8_t>(e.rand_below(kUplinks));
        }
        picks.erase(pick);
      }
    };
    env.on_response = [this](Env& e, int lane, uint32_t word, const asl::PickTrace*) {
      answers[{e.cycle() - asl::kPickLatency, lane}] = decode(word);
    };
  }

  // a leaf of a given bank, or of any bank, not used before by the test
  uint16_t fresh_leaf(int bank = -1) {
    for (size_t i = 0; i < free_leaves.size(); i++) {
      if (bank >= 0 && (free_leaves[i] & 7) != bank) continue;
      uint16_t leaf = free_leaves[i];
      free_leaves.erase(free_leaves.begin() + static_cast<long>(i));
      return leaf;
    }
    env.fail("no unused leaf left in bank " + std::to_string(bank));
    return 0;
  }

  void arrive(int64_t c, int lane, uint16_t leaf, uint8_t tag, uint8_t congestion) {
    arrivals[c].push_back({lane, tol_arrival_shim(leaf, tag, congestion)});
  }
  void pick(int64_t c, int lane, uint16_t leaf) { picks[c].push_back({lane, leaf}); }

  Answer answer(int64_t accepted, int lane) const {
    auto found = answers.find({accepted, lane});
    return found == answers.end() ? Answer() : found->second;
  }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  uint32_t counter(int index) { return env.apb_read(counter_addr(index)); }
};

void start(Env& env, PickBench& bench) {
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run(2);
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
      if (!first.feedback || first.tag != e || first.metric != old_value)
        env.fail(name + ": first pick " + text(first) + ", expected tag " + std::to_string(e) +
                 " metric " + std::to_string(old_value));
      bool reported = false;
      for (int64_t c : follow) {
        Answer next = bench.answer(c, lane);
        if (!next.seen) env.fail(name + ": no response to the pick of cycle " + std::to_string(c));
        if (!next.feedback || next.tag != e) continue;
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
      if (!first.feedback || first.tag != e || first.metric != want)
        env.fail(name + ": pick " + text(first) + ", expected tag " + std::to_string(e) + " metric " +
                 std::to_string(want));
      Answer last = bench.answer(later, 1);
      if (!sees && (!last.feedback || last.tag != e || last.metric != new_value))
        env.fail(name + ": later pick " + text(last) + ", expected the queued arrival's change: tag " +
                 std::to_string(e) + " metric " + std::to_string(new_value));
      if (sees && (!last.feedback || last.tag != ((e + 1) & 0x3F)))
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
        if (!got.feedback || got.tag != tag || got.metric != want)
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
      if (!got.seen || got.feedback)
        env.fail(name + ": pick of cycle F+" + std::to_string(p - f) + " reading in the clear window: " +
                 text(got) + ", expected feedback 0");
    }
    int expect_tag = 0;
    for (int64_t p = f + 135; p < from + 400; p++) {
      Answer got = bench.answer(p, 0);
      if (got.feedback && got.tag == late_tag && got.metric == 6 && p > f + 140) {
        expect_tag = (late_tag + 1) & 0x3F;
        continue;
      }
      if (!got.feedback || got.tag != expect_tag || got.metric != 0) {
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

}  // namespace tb
