// ============================================================================
// tb_irqpick.cpp : picks after reset and late interrupt clears
// ============================================================================
#include "tb_irqpick.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"
#include "tb_plan.h"
#include "tb_irq.h"
#include "tb_vpi.h"

namespace tb {

namespace {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

constexpr int     kRows          = asl::kLeaves / 8;
constexpr int     kColumns       = kUplinks / 8;
constexpr int     kResetTrials   = 4;
constexpr int64_t kBurstCycles   = 7;    // cycles 0 to 6
constexpr int64_t kFirstValid    = 136;  // first cycle whose pick read is valid
constexpr int64_t kWatch         = 12;   // cycles followed after each W1C

constexpr uint32_t kBitTlPerr   = 1u << asl::kIrqTlPerr;
constexpr uint32_t kBitShimBad  = 1u << asl::kIrqShimBad;
constexpr uint32_t kBitGapDrop  = 1u << asl::kIrqGapDrop;
constexpr uint32_t kBitSkewPerr = 1u << asl::kIrqSkewPerr;
constexpr uint32_t kBitSkewLost = 1u << asl::kIrqSkewLost;

uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

std::string num(int64_t value) { return std::to_string(value); }

std::string fields(uint32_t word) {
  return "kind " + num(asl::shim_kind(word)) + " payload " + num(asl::shim_payload(word)) + " (" + hex(word) + ")";
}

// ============================================================================
// pick_reset
// ============================================================================
struct Survey {
  int words   = 0;
  int nonzero = 0;
  int unread  = 0;
};

// nonzero words of the to-leaf entry and pointer arrays
void survey(Survey& entries, Survey& pointers) {
  for (int bank = 0; bank < 8; bank++) {
    for (int row = 0; row < kRows; row++) {
      uint64_t word = 0;
      for (int column = 0; column < kColumns; column++) {
        entries.words++;
        if (!read_word(tol_ram(bank, column), row, word)) entries.unread++;
        else if (word) entries.nonzero++;
      }
      pointers.words++;
      if (!read_word(pointer_ram(bank), row, word)) pointers.unread++;
      else if (word) pointers.nonzero++;
    }
  }
}

// Random words replace the arrays before a later reset, since only the first
// power-up of a simulation draws them from the seed.
void scramble(Env& env) {
  for (int bank = 0; bank < 8; bank++) {
    for (int row = 0; row < kRows; row++) {
      for (int column = 0; column < kColumns; column++) write_word(tol_ram(bank, column), row, env.rand64());
      write_word(pointer_ram(bank), row, env.rand64());
    }
  }
}

struct ResetPicks {
  explicit ResetPicks(Env& e) : env(e) {}
  Env& env;

  std::array<std::array<uint16_t, kLanes>, kBurstCycles> burst{};
  uint16_t edge_leaf = 0;
  std::map<std::pair<int64_t, int>, uint32_t> answers;

  void attach() {
    env.traffic = [this](Env& e, CycleIn& in) {
      const int64_t c = e.cycle();
      if (c >= 0 && c < kBurstCycles) {
        for (int lane = 0; lane < kLanes; lane++) request(in, lane, burst[c][lane]);
      } else if (c >= kFirstValid - 2 && c <= kFirstValid) {
        request(in, 0, edge_leaf);
      }
    };
    env.on_response = [this](Env& e, int lane, uint32_t word, const asl::PickTrace*) {
      answers[{e.cycle() - asl::kPickLatency, lane}] = word;
    };
  }

  void request(CycleIn& in, int lane, uint16_t leaf) {
    in.pick[lane].valid  = true;
    in.pick[lane].leaf   = leaf;
    in.pick[lane].uplink = static_cast<uint8_t>(env.rand_below(kUplinks));
  }

  void draw() {
    for (auto& cycle : burst)
      for (int lane = 0; lane < kLanes; lane++)
        cycle[lane] = static_cast<uint16_t>((env.rand_below(kRows) << 3) | static_cast<uint32_t>(lane));
    edge_leaf = static_cast<uint16_t>(env.rand_below(asl::kLeaves));
    answers.clear();
  }

  const uint32_t* answer(int64_t accepted, int lane) const {
    auto found = answers.find({accepted, lane});
    return found == answers.end() ? nullptr : &found->second;
  }

  void expect_count(int index, uint32_t want, const std::string& what) {
    uint32_t value = env.apb_read(counter_addr(index));
    if (value != want)
      env.fail(what + ": " + asl::counter_name(index) + " " + num(value) + ", expected " + num(want));
  }
};

}  // namespace

// Every read before cycle 136 after reset is not valid (sections 8.6 and
// 8.7), so requests in cycles 0 to 6 answer kind none with payload 0 and
// count in PICKS only, whatever the power-up contents. The first trial takes
// the arrays as the simulator drew them, the later ones random words written
// before the reset.
bool test_pick_reset(Env& env) {
  if (!env.cong()) {
    env.fail("pick_reset needs the full build");
    return env.finish("pick_reset");
  }
  ResetPicks bench(env);
  bench.attach();

  for (int trial = 0; trial < kResetTrials; trial++) {
    const std::string name = "pick_reset trial " + num(trial);
    if (trial > 0) scramble(env);
    Survey entries, pointers;
    survey(entries, pointers);
    printf("%s: %s, %d of %d to-leaf words and %d of %d pointer words nonzero\n", name.c_str(),
           trial == 0 ? "power-up contents" : "contents written before reset", entries.nonzero, entries.words,
           pointers.nonzero, pointers.words);
    if (entries.unread || pointers.unread) {
      env.fail(name + ": " + num(entries.unread + pointers.unread) + " to-leaf words not reachable through VPI");
      break;
    }
    if (entries.nonzero < entries.words / 2 || pointers.nonzero < pointers.words / 2)
      env.fail(name + ": to-leaf arrays are not random before reset, so the trial shows nothing");

    bench.draw();
    env.reset(3 + static_cast<int>(env.rand_below(4)));

    // the burst, counted before the first valid read
    while (env.cycle() < kBurstCycles + asl::kPickLatency + 4) env.tick();
    int carried = 0;
    for (int64_t c = 0; c < kBurstCycles; c++) {
      for (int lane = 0; lane < kLanes; lane++) {
        const uint32_t* word = bench.answer(c, lane);
        const std::string what = name + ": pick of cycle " + num(c) + " lane " + num(lane) + " leaf " +
                                 num(bench.burst[c][lane]);
        if (!word) {
          env.fail(what + ": no response");
          continue;
        }
        if (asl::shim_kind(*word) != asl::kShimNone || asl::shim_payload(*word) != 0) {
          carried++;
          env.fail(what + ": " + fields(*word) + ", expected kind none with payload 0");
        }
      }
    }
    printf("%s: %d of %lld burst responses carried a payload\n", name.c_str(), carried,
           static_cast<long long>(kBurstCycles * kLanes));

    const uint32_t burst = static_cast<uint32_t>(kBurstCycles * kLanes);
    bench.expect_count(asl::kCntPicks, burst, name + ", after the burst");
    bench.expect_count(asl::kCntPickChanged, 0, name + ", after the burst");
    bench.expect_count(asl::kCntPickRefresh, 0, name + ", after the burst");
    bench.expect_count(asl::kCntTlPerr, 0, name + ", after the burst");
    bench.expect_count(asl::kCntSkewPerr, 0, name + ", after the burst");
    uint32_t status = env.apb_read(reg::kIrqStatus);
    if (status & (kBitTlPerr | kBitSkewPerr))
      env.fail(name + ": IRQ_STATUS " + hex(status) + " after the burst, TL_PERR and SKEW_PERR expected clear");
    if (env.cycle() >= kFirstValid - 2) env.fail(name + ": counter reads ran into the boundary picks");

    // Reads in 135 and 136. The cleared row refreshes tag 0 from pointer 0,
    // then tag 1 from the forwarded pointer.
    while (env.cycle() < kFirstValid + asl::kPickLatency + 4) env.tick();
    struct Edge {
      int64_t accepted;
      bool    pair;
      uint8_t tag;
    };
    for (const Edge& edge : {Edge{kFirstValid - 2, false, 0}, Edge{kFirstValid - 1, true, 0},
                             Edge{kFirstValid, true, 1}}) {
      const uint32_t* word = bench.answer(edge.accepted, 0);
      const std::string what = name + ": pick of cycle " + num(edge.accepted) + " reading in cycle " +
                               num(edge.accepted + 1) + " leaf " + num(bench.edge_leaf);
      if (!word) {
        env.fail(what + ": no response");
        continue;
      }
      bool good = edge.pair ? asl::shim_kind(*word) == asl::kShimPair && asl::shim_ftag(*word) == edge.tag &&
                                  asl::shim_fmetric(*word) == 0
                            : asl::shim_kind(*word) == asl::kShimNone && asl::shim_payload(*word) == 0;
      if (!good)
        env.fail(what + ": " + fields(*word) + ", expected " +
                 (edge.pair ? "a refresh of tag " + num(edge.tag) + " with metric 0" : std::string("kind none")));
    }
    bench.expect_count(asl::kCntPicks, burst + 3, name + ", after the boundary picks");
    bench.expect_count(asl::kCntPickRefresh, 2, name + ", after the boundary picks");
    bench.expect_count(asl::kCntPickChanged, 0, name + ", after the boundary picks");
    bench.expect_count(asl::kCntTlPerr, 0, name + ", after the boundary picks");
    env.run(100);
  }
  env.traffic     = nullptr;
  env.on_response = nullptr;
  env.wait_init_done();
  return env.finish("pick_reset");
}

// ============================================================================
// irq_clear_late
// ============================================================================
namespace {

struct IrqBench {
  explicit IrqBench(Env& e) : env(e) {}
  Env& env;
  IrqPin irq;

  struct StampPlan {
    int      lane;
    uint16_t leaf;
    uint8_t  tag;
    uint16_t x;
  };

  std::map<int64_t, std::vector<std::pair<int, uint32_t>>> shims;
  std::map<int64_t, std::vector<StampPlan>> stamps;
  PickPlanMap picks;
  std::map<int64_t, uint32_t> clears;  // W1C data by setup cycle
  LeafPool leaves;

  bool attach() {
    leaves.fill(env, asl::kLeaves);
    env.traffic = [this](Env& e, CycleIn& in) { drive(e, in); };
    return irq.attach(env);
  }

  void drive(Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    irq.sample(e);

    // x is taken against the stamp of the arrival cycle
    auto plan = stamps.find(c);
    if (plan != stamps.end()) {
      const uint16_t own = e.model().stamp_now();
      for (const StampPlan& one : plan->second)
        shims[c].push_back(
            {one.lane, asl::shim_stamp(one.leaf, one.tag, 0, static_cast<uint16_t>((own - one.x) & 0x1FF))});
      stamps.erase(plan);
    }
    auto shim = shims.find(c);
    if (shim != shims.end()) {
      for (const auto& one : shim->second) in.arr[one.first] = asl::ArrIn{true, one.second};
      shims.erase(shim);
    }
    drive_picks(picks, e, c, in);
    auto clear = clears.find(c);
    if (clear != clears.end()) {
      if (e.apb_busy()) e.fail("W1C planned for setup in cycle " + num(c) + " found the APB busy");
      e.apb_start(true, reg::kIrqStatus, clear->second);
      clears.erase(clear);
    }
  }

  uint16_t fresh_leaf(int bank = -1) { return leaves.take(env, bank); }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  // a W1C whose access phase ends in cycle w
  void clear_at(int64_t w, uint32_t bits) { clears[w - 1] = bits; }

  // Eight reports of different leaves in cycles a and a+1. The queue takes
  // the first four in a+1 and drops three of the second four in a+2.
  void overflow_reports(int64_t a) {
    for (int k = 0; k < 2 * kLanes; k++)
      shims[a + k / kLanes].push_back(
          {k % kLanes, asl::shim_report(fresh_leaf(), static_cast<uint8_t>(env.rand_below(kUplinks)),
                                        static_cast<uint8_t>(env.rand_below(8)),
                                        static_cast<uint16_t>(env.rand_below(256)))});
  }

  void stamp(int64_t a, int lane, uint16_t leaf, uint8_t tag, uint16_t x) {
    stamps[a].push_back({lane, leaf, tag, x});
  }

  int64_t next_window() {
    const int64_t boundary = env.model().last_window_boundary();
    for (int guard = 0; env.model().last_window_boundary() == boundary; guard++) {
      if (guard > 200000) {
        env.fail("no window boundary within 200000 cycles");
        break;
      }
      env.tick();
    }
    return env.cycle();
  }

  int first_rise(int64_t from, int64_t to) const {
    for (int64_t c = from; c <= to; c++)
      if (irq.at(c) == 1) return static_cast<int>(c - from);
    return -1;
  }

  void expect_levels(int64_t from, int64_t to, const std::function<int(int64_t)>& want, const std::string& what) {
    for (int64_t c = from; c <= to; c++) {
      if (irq.at(c) == want(c)) continue;
      env.fail(what + ": irq " + num(irq.at(c)) + " in cycle " + num(c) + ", expected " + num(want(c)));
      return;
    }
  }

  void expect_count(int index, uint32_t before, uint32_t delta, const std::string& what) {
    uint32_t value = env.apb_read(counter_addr(index));
    if (value - before != delta)
      env.fail(what + ": " + asl::counter_name(index) + " grew by " + num(value - before) + ", expected " + num(delta));
  }
};

}  // namespace

// A W1C whose access phase ends in W clears every IRQ_STATUS bit from W+1,
// so with no other enabled bit set irq is low from W+2 (sections 3.1 and
// 9.3). The sets of bits 11 to 13 reach the register one cycle after those
// of the other bits, and a set that reaches it in the cycle a clear takes
// effect wins.
bool test_irq_clear_late(Env& env) {
  if (!env.cong()) {
    env.fail("irq_clear_late needs the full build");
    return env.finish("irq_clear_late");
  }
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  IrqBench bench(env);
  if (!bench.attach()) return env.finish("irq_clear_late");
  env.wait_init_done();
  env.set_ctrl(true, true, false);
  env.set_skew_window(1);
  env.apb_write(reg::kIrqStatus, ASL_IRQ_ALL);

  // One case per bit: the set, measured as the lag from its event cycle to
  // the irq rise, then a W1C with the bit quiet.
  struct Case {
    const char* name;
    uint32_t    bit;
    int         counter;
    uint32_t    events;
    int64_t     event = -1;  // event cycle of the set
    int         lag   = -1;  // irq rise after the event cycle
  };
  std::vector<Case> cases = {{"SHIM_BAD", kBitShimBad, asl::kCntShimBad, 1},
                             {"GAP_DROP", kBitGapDrop, asl::kCntGapDrop, 3},
                             {"SKEW_PERR", kBitSkewPerr, asl::kCntSkewPerr, 1},
                             {"SKEW_LOST", kBitSkewLost, asl::kCntSkewLost, 1}};

  for (Case& one : cases) {
    const std::string name = std::string("irq_clear_late ") + one.name;
    env.apb_write(reg::kIrqEnable, one.bit);
    const uint32_t before = env.apb_read(counter_addr(one.counter));
    int64_t from          = env.cycle() + 4;

    if (one.bit == kBitShimBad) {
      bench.shims[from].push_back({1, asl::shim_word(bench.fresh_leaf(), 0, 0, asl::kShimPair, 0, 0)});
      one.event = from;
    } else if (one.bit == kBitGapDrop) {
      bench.overflow_reports(from);
      one.event = from + 2;  // section 12.5, the second four enter in a+2
    } else if (one.bit == kBitSkewPerr) {
      // an entry cleared by the init and flipped reads with a parity error
      // at the next sample of its leaf, measured in a+1 and counted in a+2
      const uint16_t leaf = bench.fresh_leaf();
      env.inject_skew_entry_error(leaf, static_cast<int>(env.rand_below(64)));
      bench.stamp(from, 1, leaf, 1, 100);
      one.event = from + 2;
    } else {
      // Two leaves of one bank finish a window in the next one while
      // pointer writes of a third leaf of the bank hold its port, so the
      // first result waits in the slot and the second replaces it.
      const int bank      = static_cast<int>(env.rand_below(8));
      const uint16_t busy = bench.fresh_leaf(bank);
      const uint16_t lost = bench.fresh_leaf(bank);
      const uint16_t kept = bench.fresh_leaf(bank);
      int64_t b = bench.next_window();
      bench.stamp(b + 2, 1, lost, 1, 10);
      bench.stamp(b + 3, 1, lost, 2, 40);
      bench.stamp(b + 6, 2, kept, 1, 60);
      bench.stamp(b + 7, 2, kept, 2, 110);
      bench.run_until(b + 16);
      b = bench.next_window();
      for (int i = 2; i < 40; i++) bench.picks[b + i].push_back({0, busy});
      bench.stamp(b + 10, 1, lost, 1, 10);
      bench.stamp(b + 11, 2, kept, 1, 60);
      from      = b;
      one.event = b + 15;  // presented in b+13 and b+14, replaced at the end of b+14
    }
    bench.run_until(one.event + 40);
    bench.expect_count(one.counter, before, one.events, name + " events");
    one.lag = bench.first_rise(one.event, one.event + 20);
    if (one.lag < 0) {
      env.fail(name + ": irq did not rise within 20 cycles of the event in cycle " + num(one.event));
      env.apb_write(reg::kIrqStatus, ASL_IRQ_ALL);
      continue;
    }
    bench.expect_levels(from, one.event + one.lag - 1, [](int64_t) { return 0; }, name + ", before the set");
    printf("%s: event in cycle %lld, irq high from %lld (lag %d)\n", name.c_str(),
           static_cast<long long>(one.event), static_cast<long long>(one.event + one.lag), one.lag);

    const int64_t w = env.cycle() + 6;
    bench.clear_at(w, one.bit);
    bench.run_until(w + kWatch);
    bench.expect_levels(w - 2, w + kWatch - 1, [w](int64_t c) { return c <= w + 1 ? 1 : 0; },
                        name + ", W1C with access phase ending in cycle " + num(w));
    bench.irq.compare(env, w - 2, w + kWatch - 1, name + " against the model");
    env.run(10);
  }

  // The lag from the event cycle to the rise is measured, not checked,
  // because the specification ties no interrupt set to a cycle.
  printf("irq_clear_late: irq rise after the event cycle:");
  for (const Case& one : cases) printf(" %s %d", one.name, one.lag);
  printf("\n");

  // GAP_DROP set held from h = W+1+offset while the bit is already set: a
  // set in W+1 wins over the clear, one in W is cleared, and one in W+2
  // comes back after one low cycle
  const Case& gap = cases[1];
  if (gap.lag >= 0) {
    env.apb_write(reg::kIrqEnable, kBitGapDrop);
    for (int offset : {0, -1, 1, 0}) {
      const std::string name = "irq_clear_late GAP_DROP set held from W+" + num(1 + offset);
      int64_t a = env.cycle() + 4;
      bench.overflow_reports(a);
      bench.run_until(a + gap.lag + 12);
      const int64_t w    = env.cycle() + 12;
      const int64_t held = w + 1 + offset;
      a                  = held + 1 - gap.lag - 2;  // rise = event + lag = held + 1, event = a + 2
      bench.overflow_reports(a);
      bench.clear_at(w, kBitGapDrop);
      bench.run_until(w + kWatch);
      auto level = [w, held](int64_t c) {
        const int64_t s = c - 1;  // status held in c-1
        if (s < w + 1) return 1;
        return held >= w + 1 && s >= held ? 1 : 0;
      };
      bench.expect_levels(w - 2, w + kWatch - 1, level, name);
      env.apb_write(reg::kIrqStatus, ASL_IRQ_ALL);
      env.run(10);
    }
  }
  env.apb_write(reg::kIrqEnable, 0);
  env.apb_write(reg::kIrqStatus, ASL_IRQ_ALL);
  return env.finish("irq_clear_late");
}

}  // namespace tb
