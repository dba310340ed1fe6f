// ============================================================================
// tb_errors.cpp : injected parity errors and interrupt tests
// ============================================================================
#include "tb_errors.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"
#include "tb_vpi.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kLatency;
using asl::kUplinks;

namespace {

constexpr uint32_t kBitFltPerr    = 1u << asl::kIrqFltPerr;
constexpr uint32_t kBitCtbPerr    = 1u << asl::kIrqCtbPerr;
constexpr uint32_t kBitShimBad    = 1u << asl::kIrqShimBad;
constexpr uint32_t kBitInitDone   = 1u << asl::kIrqInitDone;
constexpr uint32_t kBitCommitDone = 1u << asl::kIrqCommitDone;

uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

// -------------------------------------------------------------- VPI access
std::string ctb_ram(int copy, int bank, int column) {
  char name[160];
  snprintf(name, sizeof(name), "%s.g_cong.u_ctb.g_copy[%d].g_bank[%d].g_col[%d].u_ram.mem_q", kTop,
           copy, bank, column);
  return name;
}

// -------------------------------------------------------------- bench
struct Seen {
  asl::DescTrace trace;
  uint8_t uplink = 0;
  uint8_t kind   = 0;
};

struct Bench {
  explicit Bench(Env& e) : env(e) {}
  Env& env;

  // background traffic
  double load = 0.6;
  std::vector<uint8_t> groups{1};
  std::vector<uint16_t> leaves{0};
  size_t pool_size = 96;
  std::array<std::vector<Flow>, kLanes> pool;
  std::array<std::set<uint32_t>, kLanes> reserved;
  double tx_rate = 0.0;
  std::set<uint8_t> tx_avoid;
  double arr_rate = 0.0;
  std::vector<uint16_t> arr_leaves{0};
  std::set<std::pair<uint16_t, uint8_t>> arr_avoid;

  // directed stimulus for the next cycle
  std::array<std::optional<asl::DescIn>, kLanes> desc;
  std::array<std::optional<uint32_t>, kLanes> arr;
  bool background_off = false;

  // irq pin per cycle, -1 before the first sample
  vpiHandle irq_pin = nullptr;
  std::vector<int8_t> irq_hist;

  // decisions of directed descriptors
  std::set<std::pair<int64_t, int>> watch;
  std::map<std::pair<int64_t, int>, Seen> seen;

  bool attach() {
    irq_pin = vpi_lookup(std::string(kTop) + ".irq");
    if (!irq_pin) env.fail("no VPI access to " + std::string(kTop) + ".irq");
    env.traffic     = [this](Env&, CycleIn& in) { generate(in); };
    env.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
      auto key = std::make_pair(trace.t, lane);
      if (watch.count(key)) seen[key] = Seen{trace, uplink, kind};
    };
    return irq_pin != nullptr;
  }

  uint32_t index_of(const Key& key) const {
    return asl::hash_h0(env.model().active_seed(0), key) & 0x3FFF;
  }

  Flow fresh_flow(int lane, uint8_t group, uint16_t leaf) {
    Flow flow;
    do {
      flow.key = env.random_key();
    } while (reserved[lane].count(index_of(flow.key)));
    flow.group = group;
    flow.leaf  = leaf;
    flow.lane  = lane;
    return flow;
  }

  Flow background_flow(int lane) {
    return fresh_flow(lane, groups[env.rand_below(static_cast<uint32_t>(groups.size()))],
                      leaves[env.rand_below(static_cast<uint32_t>(leaves.size()))]);
  }

  void generate(CycleIn& in) {
    int64_t c = env.cycle();
    if (irq_pin && c >= 0) {
      s_vpi_value data;
      data.format = vpiIntVal;
      vpi_get_value(irq_pin, &data);
      if (static_cast<int64_t>(irq_hist.size()) <= c) irq_hist.resize(static_cast<size_t>(c) + 1, -1);
      irq_hist[static_cast<size_t>(c)] = static_cast<int8_t>(data.value.integer & 1);
    }

    for (int lane = 0; lane < kLanes; lane++) {
      asl::DescIn& out = in.desc[lane];
      if (desc[lane]) {
        out = *desc[lane];
        desc[lane].reset();
        continue;
      }
      if (background_off || !env.chance(load)) continue;
      auto& flows = pool[lane];
      Flow flow;
      if (flows.size() >= pool_size && env.chance(0.95)) {
        flow = flows[env.rand_below(static_cast<uint32_t>(flows.size()))];
      } else {
        flow = background_flow(lane);
        if (flows.size() < pool_size)
          flows.push_back(flow);
        else
          flows[env.rand_below(static_cast<uint32_t>(flows.size()))] = flow;
      }
      out.valid = true;
      out.key   = flow.key;
      out.group = flow.group;
      out.leaf  = flow.leaf;
      out.len   = static_cast<uint16_t>(64 + env.rand_below(9000));
    }

    for (int lane = 0; lane < kLanes; lane++) {
      if (tx_rate > 0 && !background_off && env.chance(tx_rate)) {
        uint8_t uplink;
        do {
          uplink = static_cast<uint8_t>(env.rand_below(kUplinks));
        } while (tx_avoid.count(uplink));
        in.tx[lane].valid  = true;
        in.tx[lane].uplink = uplink;
        in.tx[lane].bytes  = static_cast<uint16_t>(64 + env.rand_below(4000));
      }
      if (arr[lane]) {
        in.arr[lane].valid = true;
        in.arr[lane].shim  = *arr[lane];
        arr[lane].reset();
      } else if (arr_rate > 0 && !background_off && env.chance(arr_rate)) {
        uint16_t leaf  = arr_leaves[env.rand_below(static_cast<uint32_t>(arr_leaves.size()))];
        uint8_t uplink = static_cast<uint8_t>(env.rand_below(kUplinks));
        if (arr_avoid.count({leaf, uplink})) continue;
        uint8_t metric = static_cast<uint8_t>(env.rand_below(8));
        bool pair      = env.chance(0.8);
        uint8_t cong   = static_cast<uint8_t>(env.rand_below(8));
        uint8_t tag    = static_cast<uint8_t>(env.rand_below(kUplinks));
        uint32_t shim  = pair ? asl::shim_pair(leaf, tag, cong, uplink, metric) : asl::shim_none(leaf, tag, cong);
        in.arr[lane].valid = true;
        in.arr[lane].shim  = shim;
      }
    }
  }

  // one directed descriptor in the next cycle; returns its cycle
  int64_t send(const Flow& flow) {
    asl::DescIn d;
    d.valid = true;
    d.key   = flow.key;
    d.group = flow.group;
    d.leaf  = flow.leaf;
    d.len   = static_cast<uint16_t>(64 + env.rand_below(1500));
    desc[flow.lane] = d;
    int64_t t = env.cycle();
    watch.insert({t, flow.lane});
    env.tick();
    return t;
  }

  const Seen* decision(int64_t t, int lane) const {
    auto found = seen.find({t, lane});
    return found == seen.end() ? nullptr : &found->second;
  }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  int irq_at(int64_t c) const {
    return (c >= 0 && c < static_cast<int64_t>(irq_hist.size())) ? irq_hist[static_cast<size_t>(c)] : -1;
  }

  void expect_irq(int64_t c, int level, const std::string& what) {
    if (irq_at(c) != level)
      env.fail("irq in cycle " + std::to_string(c) + " is " + std::to_string(irq_at(c)) + ", expected " +
               std::to_string(level) + " (" + what + ")");
  }

  void expect_irq_span(int64_t from, int64_t to, int level, const std::string& what) {
    for (int64_t c = from; c <= to; c++) {
      if (irq_at(c) != level) {
        expect_irq(c, level, what);
        return;
      }
    }
  }

  int64_t first_irq(int64_t from, int64_t to, int level) const {
    for (int64_t c = from; c <= to; c++)
      if (irq_at(c) == level) return c;
    return -1;
  }

  // APB write; returns the cycle W whose access phase completed it
  int64_t write(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    if (!env.apb_write(addr, data, strb)) env.fail("write " + hex(addr) + " refused");
    return env.cycle() - 1;
  }

  // APB read; *taken is the cycle it takes its data, one after its setup
  // cycle (section 9.1)
  uint32_t read(uint16_t addr, int64_t* taken = nullptr) {
    while (env.apb_busy()) env.tick();
    int64_t t      = env.cycle() + 1;
    uint32_t value = env.apb_read(addr);
    if (taken) *taken = t;
    return value;
  }

  // A counter read taking its data in cycle t shows every event up to t-4
  // and none after t (section 9.2).
  bool check_count(int index, int64_t t, uint32_t value, const std::string& what) {
    uint32_t due = 0, latest = 0;
    if (!env.model().counter_after(index, t - asl::kCountSeen, &due) ||
        !env.model().counter_after(index, t, &latest)) {
      env.fail(what + ": no model history of " + asl::counter_name(index) + " around cycle " + std::to_string(t));
      return false;
    }
    if (value >= due && value <= latest) return true;
    env.fail(what + ": " + asl::counter_name(index) + " read taking its data in cycle " + std::to_string(t) + " is " +
             std::to_string(value) + ", model " +
             (due == latest ? std::to_string(due) : std::to_string(due) + " to " + std::to_string(latest)));
    return false;
  }

  // counter read against the model in its data cycle
  uint32_t read_count(int index, const std::string& what, int64_t* taken = nullptr) {
    int64_t t      = 0;
    uint32_t value = read(counter_addr(index), &t);
    check_count(index, t, value, what);
    if (taken) *taken = t;
    return value;
  }

  // irq in cycle t+1 follows IRQ_STATUS & IRQ_ENABLE as read in cycle t (section 9.3)
  void check_irq_follows(int64_t t, uint32_t status, uint32_t enable) {
    while (env.cycle() <= t + 1) env.tick();
    int want = (status & enable & 0x7FF) ? 1 : 0;
    if (irq_at(t + 1) != want)
      env.fail("irq in cycle " + std::to_string(t + 1) + " is " + std::to_string(irq_at(t + 1)) +
               " but IRQ_STATUS " + hex(status) + " read in cycle " + std::to_string(t) + " with IRQ_ENABLE " +
               hex(enable));
  }

  // W1C of bits whose only enabled source is set and quiet: irq high in W+1, low in W+2
  void clear_and_check(uint32_t bits, const std::string& what) {
    int64_t w = write(reg::kIrqStatus, bits);
    run_until(w + 3);
    expect_irq(w + 1, 1, what + ", cycle after the W1C write");
    expect_irq(w + 2, 0, what + ", two cycles after the W1C write");
  }

  void arrival(int lane, uint16_t leaf, uint8_t uplink, uint8_t metric) {
    uint8_t cong = static_cast<uint8_t>(env.rand_below(8));
    uint8_t tag  = static_cast<uint8_t>(env.rand_below(kUplinks));
    arr[lane]    = asl::shim_pair(leaf, tag, cong, uplink, metric);
  }
};

// -------------------------------------------------------------- setup helpers
std::vector<uint8_t> slots_of(Env& env, const std::vector<uint8_t>& members) {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = members[s % members.size()];
  std::shuffle(slots.begin(), slots.end(), env.rng);
  return slots;
}

std::vector<uint8_t> pick_members(Env& env, int count) {
  std::vector<uint8_t> all(kUplinks);
  for (int m = 0; m < kUplinks; m++) all[m] = static_cast<uint8_t>(m);
  std::shuffle(all.begin(), all.end(), env.rng);
  all.resize(static_cast<size_t>(count));
  return all;
}

void start_block(Env& env) {
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
}

// the post-init window ends G quanta after the init; starts inside it take the hash path
void wait_window_clear(Bench& bench) {
  for (int i = 0; i < 4000; i++) {
    if (!(bench.read(reg::kStatus) & 4)) return;
    bench.env.run(8);
  }
  bench.env.fail("STATUS.WINDOW still set 40000 cycles after the init");
}

// -------------------------------------------------------------- flowlet entry
struct FltEntry {
  bool     valid     = false;
  bool     contended = false;
  bool     inherited = false;
  uint8_t  path      = 0;
  uint32_t tag       = 0;
  uint32_t ts        = 0;

  uint64_t word() const {
    uint64_t w = (ts & 0xFFFull) | (static_cast<uint64_t>(path & 0x3F) << 12) |
                 (static_cast<uint64_t>(tag & 0x1FFFF) << 18) | (static_cast<uint64_t>(inherited) << 35) |
                 (static_cast<uint64_t>(contended) << 36) | (static_cast<uint64_t>(valid) << 37);
    return w | (static_cast<uint64_t>(__builtin_popcountll(w) & 1) << 38);
  }

  // the write a traced decision made (section 5.4)
  void apply(const asl::DescTrace& trace, uint32_t flow_tag) {
    if (!trace.wrote) return;
    if (trace.cls == asl::kClassHit) {
      ts = static_cast<uint32_t>(trace.tq & 0xFFF);
    } else if (trace.cls == asl::kClassCollision) {
      contended = true;
    } else {
      valid     = true;
      tag       = flow_tag;
      path      = trace.result.uplink;
      ts        = static_cast<uint32_t>(trace.tq & 0xFFF);
      contended = false;
      inherited = trace.result.kind != asl::kCong;
    }
  }
};

std::string flt_fields(uint64_t w) {
  char text[160];
  snprintf(text, sizeof(text), "word=%010llx ts=%llu path=%llu tag=%05llx inh=%llu cont=%llu valid=%llu par=%llu",
           static_cast<unsigned long long>(w), static_cast<unsigned long long>(w & 0xFFF),
           static_cast<unsigned long long>((w >> 12) & 0x3F), static_cast<unsigned long long>((w >> 18) & 0x1FFFF),
           static_cast<unsigned long long>((w >> 35) & 1), static_cast<unsigned long long>((w >> 36) & 1),
           static_cast<unsigned long long>((w >> 37) & 1), static_cast<unsigned long long>((w >> 38) & 1));
  return text;
}

}  // namespace

// -------------------------------------------------------------- flt_parity
// A flow's entry is flipped while the flow is quiet; its next packet finds an
// empty entry (section 5.9), so it starts, FLT_PERR counts once and the
// interrupt rises. Without the error the packet would be a hit: GAP is long.
bool test_flt_parity(Env& env) {
  Bench bench(env);
  if (!env.flowlet()) {
    env.fail("flt_parity needs a flowlet build");
    return env.finish("flt_parity");
  }
  start_block(env);
  bench.load = 0.0;
  if (!bench.attach()) return env.finish("flt_parity");

  // The directed flows use a group of one member: the start after a flip may
  // take another path of a larger group, which the harness reports as a reorder.
  env.program_group(1, slots_of(env, pick_members(env, 8)));
  env.program_group(2, slots_of(env, pick_members(env, 16)));
  env.program_group(3, slots_of(env, pick_members(env, 3)));
  env.program_group(4, slots_of(env, pick_members(env, 1)));
  if (env.cong()) {
    env.apb_write(reg::kCtrl, 1);
    bench.tx_rate = 0.3;
  }
  bench.write(reg::kIrqEnable, kBitFltPerr);
  bench.groups = {1, 2, 3};
  bench.leaves = {1, 2, 3, 4, 5, 6, 7, 8};
  env.wait_init_done();
  wait_window_clear(bench);
  bench.write(reg::kGap, 400);

  // directed flows with indices of their own on their lane
  const int rounds = 16;
  std::vector<Flow> targets;
  for (int r = 0; r < rounds; r++) {
    int lane  = r % kLanes;
    Flow flow = bench.fresh_flow(lane, 4, static_cast<uint16_t>(env.rand_below(1024)));
    bench.reserved[lane].insert(bench.index_of(flow.key));
    targets.push_back(flow);
  }
  bench.load = 0.7;
  int64_t quiet_from = env.cycle();
  env.run(400);
  bench.expect_irq_span(quiet_from, env.cycle() - 1, 0, "no parity error injected yet");

  uint32_t perr_expected = 0;
  int last_bit = -1;
  for (int r = 0; r < rounds; r++) {
    const Flow& flow = targets[r];
    uint32_t h0      = asl::hash_h0(env.model().active_seed(0), flow.key);
    uint32_t index   = h0 & 0x3FFF, tag = (h0 >> 14) & 0x1FFFF;
    int bank = static_cast<int>(index & 7), row = static_cast<int>(index >> 3);
    std::string ram  = flt_ram(flow.lane, bank);
    FltEntry expect;

    // install the flowlet and refresh it once
    int64_t t0 = bench.send(flow);
    env.run(30 + env.rand_below(60));
    int64_t t1 = bench.send(flow);
    bench.run_until(t1 + kLatency + 1);
    const Seen* s0 = bench.decision(t0, flow.lane);
    const Seen* s1 = bench.decision(t1, flow.lane);
    if (!s0 || !s1) {
      env.fail("round " + std::to_string(r) + ": no traced decision for the directed packets");
      continue;
    }
    expect.apply(s0->trace, tag);
    expect.apply(s1->trace, tag);
    if (s1->trace.cls != asl::kClassHit)
      env.fail("round " + std::to_string(r) + ": second packet not a hit | " + asl::describe(s1->trace));

    // quiet for longer than the write buffer needs
    env.run(300 + env.rand_below(200));
    uint64_t word = 0;
    if (!read_word(ram, row, word)) {
      env.fail("no VPI access to " + ram);
      break;
    }
    if (word != expect.word())
      env.fail("round " + std::to_string(r) + ": lane " + std::to_string(flow.lane) + " index " +
               std::to_string(index) + " holds " + flt_fields(word) + ", expected " +
               flt_fields(expect.word()));

    int bit = r == 0 ? 38 : r == 1 ? 37 : static_cast<int>(env.rand_below(39));
    last_bit = bit;
    write_word(ram, row, word ^ (1ull << bit));
    env.model().inject_flt_error(flow.lane, index);
    int64_t injected = env.cycle();
    env.run(20 + env.rand_below(200));
    bench.expect_irq_span(injected, env.cycle() - 1, 0, "entry flipped but not yet looked up");

    // the lookup that finds the error, sometimes followed by a dependent one
    int64_t t2 = bench.send(flow);
    int64_t t3 = -1;
    if (r % 3 == 2) {
      env.run(env.rand_below(3));
      t3 = bench.send(flow);
    }
    bench.run_until(std::max(t2, t3) + kLatency + 1);
    perr_expected++;
    const Seen* s2 = bench.decision(t2, flow.lane);
    if (!s2) {
      env.fail("round " + std::to_string(r) + ": no traced decision after the flip");
      continue;
    }
    if (s2->trace.cls != asl::kClassStart || s2->kind == asl::kKeep)
      env.fail("round " + std::to_string(r) + ": packet after a flip of bit " + std::to_string(bit) +
               " decided kind " + std::to_string(s2->kind) + ", expected a start | " + asl::describe(s2->trace));
    expect.apply(s2->trace, tag);
    if (t3 >= 0) {
      const Seen* s3 = bench.decision(t3, flow.lane);
      if (!s3 || s3->trace.cls != asl::kClassHit || s3->kind != asl::kKeep)
        env.fail("round " + std::to_string(r) + ": dependent packet after the start not a keep" +
                 (s3 ? " | " + asl::describe(s3->trace) : std::string()));
      if (s3) expect.apply(s3->trace, tag);
    }

    // interrupt: low before the lookup, high once it counted
    env.run(40);
    bench.expect_irq_span(injected, t2, 0, "before the lookup");
    int64_t rise = bench.first_irq(t2, env.cycle() - 1, 1);
    if (rise < 0)
      env.fail("round " + std::to_string(r) + ": irq did not rise within " +
               std::to_string(env.cycle() - 1 - t2) + " cycles of the lookup in cycle " + std::to_string(t2));
    else if (r == 0)
      printf("flt_parity: lookup in cycle %lld, irq high from cycle %lld\n", static_cast<long long>(t2),
             static_cast<long long>(rise));
    else
      bench.expect_irq_span(rise, env.cycle() - 1, 1, "status set and enabled");

    int64_t taken = 0;
    uint32_t perr = bench.read_count(asl::kCntFltPerr, "round " + std::to_string(r));
    if (perr != perr_expected)
      env.fail("round " + std::to_string(r) + ": FLT_PERR " + std::to_string(perr) + ", expected " +
               std::to_string(perr_expected) + " (one per injected entry)");
    uint32_t status = bench.read(reg::kIrqStatus, &taken);
    if (!(status & kBitFltPerr)) env.fail("IRQ_STATUS.FLT_PERR clear after a parity error: " + hex(status));
    bench.check_irq_follows(taken, status, kBitFltPerr);

    // a W1C without byte 0 clears nothing
    if (r % 4 == 1) {
      int64_t w = bench.write(reg::kIrqStatus, kBitFltPerr, 0xE);
      bench.run_until(w + 3);
      bench.expect_irq(w + 2, 1, "W1C with PSTRB[0] low");
    }
    bench.clear_and_check(kBitFltPerr, "FLT_PERR clear");

    // the start rewrote the entry with good parity; the flow hits again
    env.run(60 + env.rand_below(100));
    if (read_word(ram, row, word) && word != expect.word())
      env.fail("round " + std::to_string(r) + ": after the start index " + std::to_string(index) + " holds " +
               flt_fields(word) + ", expected " + flt_fields(expect.word()));
    int64_t t4 = bench.send(flow);
    bench.run_until(t4 + kLatency + 1);
    const Seen* s4 = bench.decision(t4, flow.lane);
    if (!s4 || s4->kind != asl::kKeep || s4->uplink != s2->uplink)
      env.fail("round " + std::to_string(r) + ": packet after the rewrite not kept on uplink " +
               std::to_string(s2->uplink) + (s4 ? " | " + asl::describe(s4->trace) : std::string()));
    env.run(50);
    bench.expect_irq_span(t4, env.cycle() - 1, 0, "no new parity error");
  }
  printf("flt_parity: %u entries flipped, last bit %d\n", perr_expected, last_bit);
  return env.finish("flt_parity");
}

// -------------------------------------------------------------- ctb_parity
// Entries of destination leaf D are written with metric 7 so that an entry
// reading as 0 after a flip becomes the tile's choice (section 8.4).
bool test_ctb_parity(Env& env) {
  Bench bench(env);
  if (!env.cong()) {
    env.fail("ctb_parity needs the full build");
    return env.finish("ctb_parity");
  }
  start_block(env);
  if (!bench.attach()) return env.finish("ctb_parity");

  const uint16_t leaf = static_cast<uint16_t>(env.rand_below(1024));
  std::vector<uint8_t> members = pick_members(env, 8);
  const uint8_t u0 = members[0], u1 = members[1], u2 = members[2];
  const uint8_t gd = 5;
  env.program_group(gd, slots_of(env, members));
  env.program_group(1, slots_of(env, pick_members(env, 12)));
  env.program_group(2, slots_of(env, pick_members(env, 5)));
  env.apb_write(reg::kCtrl, 1);
  env.apb_write(reg::kLeafId, env.rand_below(1024));
  bench.write(reg::kIrqEnable, kBitCtbPerr);
  bench.groups = {1, 2};
  bench.leaves.clear();
  while (bench.leaves.size() < 24) {
    uint16_t other = static_cast<uint16_t>(env.rand_below(1024));
    if (other != leaf) bench.leaves.push_back(other);
  }
  bench.arr_leaves = bench.leaves;
  bench.arr_leaves.push_back(leaf);
  for (uint8_t m : members) bench.arr_avoid.insert({leaf, m});
  for (uint8_t m : members) bench.tx_avoid.insert(m);
  bench.load     = 0.5;
  bench.tx_rate  = 0.3;
  bench.arr_rate = 0.3;
  env.wait_init_done();
  wait_window_clear(bench);
  printf("ctb_parity: leaf %u group members", leaf);
  for (uint8_t m : members) printf(" %u", m);
  printf(", flipped uplinks %u %u %u\n", u0, u1, u2);

  auto set_member_metrics = [&](uint8_t metric) {
    for (size_t i = 0; i < members.size(); i += kLanes) {
      for (int lane = 0; lane < kLanes && i + lane < members.size(); lane++)
        bench.arrival(lane, leaf, members[i + lane], metric);
      env.tick();
    }
    env.run(12);
  };
  auto start_to_leaf = [&](int lane) { return bench.send(bench.fresh_flow(lane, gd, leaf)); };

  // row reads of leaf D by each tile since the last call
  int64_t counted_from = env.cycle();
  auto reads_of_leaf = [&](int tile_mask) {
    int reads = 0;
    for (const auto& entry : bench.seen) {
      const asl::DescTrace& trace = entry.second.trace;
      if (trace.t < counted_from || trace.leaf != leaf || !trace.granted) continue;
      if ((tile_mask >> trace.tile) & 1) reads++;
    }
    return reads;
  };
  auto choices_of = [&](uint8_t uplink, int64_t from) {
    int n = 0;
    for (const auto& entry : bench.seen)
      if (entry.second.trace.t >= from && entry.second.trace.leaf == leaf &&
          entry.second.trace.result.kind == asl::kCong && entry.second.trace.result.uplink == uplink)
        n++;
    return n;
  };

  uint32_t perr_expected = 0;
  auto check_perr = [&](const char* where) {
    env.run(50);
    uint32_t perr = bench.read_count(asl::kCntCtbPerr, where);
    if (perr != perr_expected)
      env.fail(std::string(where) + ": CTB_PERR " + std::to_string(perr) + ", expected " +
               std::to_string(perr_expected) + " (row reads of leaf " + std::to_string(leaf) +
               " that found a flipped entry)");
  };
  auto check_entry = [&](int copy, uint8_t uplink, uint8_t metric) -> uint64_t {
    uint64_t word = 0;
    std::string ram = ctb_ram(copy, leaf & 7, uplink >> 3);
    if (!read_word(ram, leaf >> 3, word)) {
      env.fail("no VPI access to " + ram);
      return 0;
    }
    uint32_t entry = static_cast<uint32_t>(word >> (8 * (uplink & 7))) & 0xFF;
    if ((entry & 7) != metric || (__builtin_popcount(entry) & 1))
      env.fail("copy " + std::to_string(copy) + " entry leaf " + std::to_string(leaf) + " uplink " +
               std::to_string(uplink) + " holds " + hex(entry) + ", expected metric " + std::to_string(metric) +
               " with even parity");
    return word;
  };
  auto flip = [&](int copy, uint8_t uplink, int bit) {
    std::string ram = ctb_ram(copy, leaf & 7, uplink >> 3);
    uint64_t word   = 0;
    if (!read_word(ram, leaf >> 3, word)) return;
    write_word(ram, leaf >> 3, word ^ (1ull << (8 * (uplink & 7) + bit)));
    env.model().inject_ctb_error(copy, leaf, uplink);
  };

  // no error yet
  set_member_metrics(7);
  for (int i = 0; i < 6; i++) {
    start_to_leaf(static_cast<int>(env.rand_below(kLanes)));
    env.run(20 + env.rand_below(30));
  }
  check_perr("before any flip");
  if (reads_of_leaf(3) == 0) env.fail("no granted row read of the leaf before the flips");
  bench.expect_irq_span(counted_from, env.cycle() - 1, 0, "no from-leaf error yet");

  // both copies flipped
  check_entry(0, u0, 7);
  check_entry(1, u0, 7);
  int bit = static_cast<int>(env.rand_below(8));
  flip(0, u0, bit);
  flip(1, u0, bit);
  int64_t injected = env.cycle();
  counted_from     = injected;
  env.run(10 + env.rand_below(80));
  bench.expect_irq_span(injected, env.cycle() - 1, 0, "entry flipped but not yet read");
  int64_t first_start = -1;
  for (int i = 0; i < 20; i++) {
    int64_t t = start_to_leaf(static_cast<int>(env.rand_below(kLanes)));
    if (first_start < 0) first_start = t;
    env.run(20 + env.rand_below(40));
  }
  env.run(kLatency + 2);
  perr_expected += reads_of_leaf(3);
  printf("ctb_parity: both copies, bit %d: %d row reads, %d chose uplink %u\n", bit, reads_of_leaf(3),
         choices_of(u0, injected), u0);
  if (reads_of_leaf(3) == 0) env.fail("no granted row read after the flip; the check did not run");
  if (choices_of(u0, injected) == 0) env.fail("no start chose the flipped uplink; the check did not run");
  check_perr("both copies flipped");
  {
    int64_t taken   = 0;
    uint32_t status = bench.read(reg::kIrqStatus, &taken);
    if (!(status & kBitCtbPerr)) env.fail("IRQ_STATUS.CTB_PERR clear after a row read error: " + hex(status));
    bench.check_irq_follows(taken, status, kBitCtbPerr);
    if (bench.first_irq(first_start, env.cycle() - 1, 1) < 0) env.fail("irq never rose for CTB_PERR");
    bench.clear_and_check(kBitCtbPerr, "CTB_PERR clear");
  }

  // an arrival rewrites the entry in both copies
  bench.arrival(0, leaf, u0, 3);
  env.tick();
  env.run(12);
  check_entry(0, u0, 3);
  check_entry(1, u0, 3);
  counted_from = env.cycle();
  for (int i = 0; i < 6; i++) {
    start_to_leaf(static_cast<int>(env.rand_below(kLanes)));
    env.run(20 + env.rand_below(30));
  }
  check_perr("after the rewrite");
  bench.expect_irq_span(counted_from, env.cycle() - 1, 0, "rewritten entry");

  // copy 1 only: pairs of starts in one cycle take both tiles
  check_entry(1, u1, 7);
  flip(1, u1, static_cast<int>(env.rand_below(8)));
  counted_from = env.cycle();
  for (int i = 0; i < 12; i++) {
    int a = static_cast<int>(env.rand_below(kLanes));
    int b = (a + 1 + static_cast<int>(env.rand_below(kLanes - 1))) % kLanes;
    bench.background_off = true;
    bench.desc[a] = asl::DescIn{true, bench.fresh_flow(a, gd, leaf).key, gd, leaf, 100};
    bench.watch.insert({env.cycle(), a});
    start_to_leaf(b);
    bench.background_off = false;
    env.run(30 + env.rand_below(30));
  }
  env.run(kLatency + 2);
  int tile0 = reads_of_leaf(1), tile1 = reads_of_leaf(2);
  printf("ctb_parity: copy 1 only: %d reads by tile 0, %d by tile 1\n", tile0, tile1);
  if (tile0 == 0 || tile1 == 0) env.fail("pairs of starts did not use both tiles; the check did not run");
  perr_expected += tile1;
  check_perr("copy 1 flipped");
  bench.clear_and_check(kBitCtbPerr, "CTB_PERR clear after copy 1");
  bench.arrival(2, leaf, u1, 7);
  env.tick();
  env.run(12);

  // Scrub passes skip the flipped entry. AGE_PERIOD 1 is taken as 2, and 48
  // starts about 270 cycles apart span some 19 epochs, past a wrap of the stamp.
  bench.write(reg::kAgePeriod, 1);
  set_member_metrics(7);
  check_entry(0, u2, 7);
  bit = static_cast<int>(env.rand_below(8));
  flip(0, u2, bit);
  flip(1, u2, bit);
  counted_from = env.cycle();
  const int64_t scrub_epoch = env.model().epoch();
  for (int i = 0; i < 48; i++) {
    env.run(200 + env.rand_below(100));
    start_to_leaf(static_cast<int>(env.rand_below(kLanes)));
  }
  env.run(kLatency + 2);
  perr_expected += reads_of_leaf(3);
  const int64_t scrub_epochs = env.model().epoch() - scrub_epoch;
  printf("ctb_parity: scrub phase, %d row reads over %lld cycles and %lld epochs\n", reads_of_leaf(3),
         static_cast<long long>(env.cycle() - counted_from), static_cast<long long>(scrub_epochs));
  if (scrub_epochs < 17)
    env.fail("scrub phase spanned " + std::to_string(scrub_epochs) + " epochs, too few for a stamp wrap");
  check_perr("after scrub passes");
  for (int copy = 0; copy < 2; copy++) {
    uint64_t word = 0;
    if (read_word(ctb_ram(copy, leaf & 7, u2 >> 3), leaf >> 3, word) &&
        !(__builtin_popcountll((word >> (8 * (u2 & 7))) & 0xFF) & 1))
      env.fail("copy " + std::to_string(copy) + " flipped entry of uplink " + std::to_string(u2) +
               " lost its parity error without a write");
  }
  bench.write(reg::kIrqStatus, 0x1FF);
  return env.finish("ctb_parity");
}

// -------------------------------------------------------------- irq
bool test_irq(Env& env) {
  Bench bench(env);
  start_block(env);
  if (!bench.attach()) return env.finish("irq");
  env.program_group(1, slots_of(env, pick_members(env, 6)));
  bench.groups = {1};
  bench.load   = 0.4;
  env.wait_init_done();
  env.run(100);

  // enable, PSTRB and W1C on status bits that are already set
  bench.expect_irq_span(0, env.cycle() - 1, 0, "nothing enabled");
  uint32_t status = bench.read(reg::kIrqStatus);
  if ((status & (kBitInitDone | kBitCommitDone)) != (kBitInitDone | kBitCommitDone))
    env.fail("INIT_DONE and COMMIT_DONE not both set after the reset init and a commit: " + hex(status));
  int64_t w = bench.write(reg::kIrqEnable, kBitInitDone);
  bench.run_until(w + 3);
  bench.expect_irq(w + 1, 0, "enable written, not yet held");
  bench.expect_irq(w + 2, 1, "status and enable set in the cycle before");
  w = bench.write(reg::kIrqEnable, 0);
  bench.run_until(w + 3);
  bench.expect_irq(w + 1, 1, "enable cleared, old value still held");
  bench.expect_irq(w + 2, 0, "enable clear held");
  w = bench.write(reg::kIrqEnable, 0xFFFFFF00u | kBitInitDone | kBitCommitDone, 0x1);
  bench.run_until(w + 3);
  bench.expect_irq(w + 2, 1, "enable written through byte 0");
  if (bench.read(reg::kIrqEnable) != (kBitInitDone | kBitCommitDone))
    env.fail("IRQ_ENABLE after a byte-0 write of bits 6 and 7 reads " + hex(bench.read(reg::kIrqEnable)));
  w = bench.write(reg::kIrqStatus, kBitInitDone | kBitCommitDone, 0xE);
  bench.run_until(w + 3);
  bench.expect_irq(w + 2, 1, "W1C without byte 0");
  w = bench.write(reg::kIrqStatus, kBitInitDone);
  bench.run_until(w + 3);
  bench.expect_irq(w + 2, 1, "COMMIT_DONE still set and enabled");
  bench.clear_and_check(kBitCommitDone, "last enabled bit cleared");
  status = bench.read(reg::kIrqStatus);
  if (status & (kBitInitDone | kBitCommitDone)) env.fail("W1C left bits set: " + hex(status));

  // INIT_DONE after a flush, polled against STATUS.INIT_BUSY, with each read
  // timed by its data cycle
  bench.write(reg::kIrqEnable, kBitInitDone);
  int64_t c = bench.write(reg::kCmd, 1);
  int64_t f = c + 1;
  int64_t done_seen = -1, busy_last = -1;
  while (env.cycle() < f + asl::kInitCycles + 40) {
    int64_t t = 0;
    uint32_t st = bench.read(reg::kStatus, &t);
    if (st & 1) busy_last = t;
    uint32_t irq = bench.read(reg::kIrqStatus, &t);
    bench.check_irq_follows(t, irq, kBitInitDone);
    if ((irq & kBitInitDone) && done_seen < 0) done_seen = t;
    if ((irq & kBitInitDone) && (t < f + asl::kInitCycles || t <= busy_last))
      env.fail("INIT_DONE read set in cycle " + std::to_string(t) + " with the init started in cycle " +
               std::to_string(f) + " and INIT_BUSY last read set in cycle " + std::to_string(busy_last));
  }
  printf("irq: flush in cycle %lld, INIT_BUSY last read set in cycle %lld, INIT_DONE first read set in %lld\n",
         static_cast<long long>(c), static_cast<long long>(busy_last), static_cast<long long>(done_seen));
  if (done_seen < 0) env.fail("INIT_DONE not set within 40 cycles of the init end");
  bench.clear_and_check(kBitInitDone, "INIT_DONE clear");

  // COMMIT_DONE after commits and a disable, polled against COMMIT_STAT.busy
  bench.write(reg::kIrqEnable, kBitCommitDone);
  bench.groups = {1, 2};
  for (int round = 0; round < 4; round++) {
    int op = round == 2 ? 2 : 1;
    if (op == 1) env.write_group_shadow(2, slots_of(env, pick_members(env, 1 + env.rand_below(10))));
    env.wait_commit_idle();
    c = bench.write(reg::kCommit, 2u | (static_cast<uint32_t>(op) << 8));
    int64_t busy_seen = -1, idle_seen = -1, set_seen = -1;
    while (idle_seen < 0 || env.cycle() < idle_seen + 12) {
      if (env.cycle() > c + 2000) {
        env.fail("COMMIT_STAT.busy still set 2000 cycles after the commit");
        break;
      }
      int64_t t = 0;
      uint32_t cs = bench.read(reg::kCommitStat, &t);
      if (cs & 1) busy_seen = t;
      else if (idle_seen < 0) idle_seen = t;
      uint32_t irq = bench.read(reg::kIrqStatus, &t);
      bench.check_irq_follows(t, irq, kBitCommitDone);
      bool set = irq & kBitCommitDone;
      if (set && set_seen < 0) set_seen = t;
      if (set && t < busy_seen)
        env.fail("COMMIT_DONE read set in cycle " + std::to_string(t) + " before COMMIT_STAT.busy read set in cycle " +
                 std::to_string(busy_seen));
      if (!set && idle_seen >= 0 && t >= idle_seen + 2)
        env.fail("COMMIT_DONE read clear in cycle " + std::to_string(t) +
                 " after COMMIT_STAT.busy read clear in cycle " + std::to_string(idle_seen));
    }
    // The commit acts from cycle C+1, so its bit is held from C+2 at the earliest.
    if (set_seen >= 0 && set_seen <= c + 1)
      env.fail("COMMIT_DONE read set in cycle " + std::to_string(set_seen) + ", commit written in cycle " +
               std::to_string(c));
    printf("irq: commit op %d in cycle %lld, busy last read %lld, idle read %lld, COMMIT_DONE read %lld\n", op,
           static_cast<long long>(c), static_cast<long long>(busy_seen), static_cast<long long>(idle_seen),
           static_cast<long long>(set_seen));
    if (set_seen < 0) env.fail("COMMIT_DONE never read set after the commit in cycle " + std::to_string(c));
    bench.clear_and_check(kBitCommitDone, "COMMIT_DONE clear");
  }

  // SHIM_BAD after arrivals with a bad version
  bench.write(reg::kIrqEnable, kBitShimBad);
  uint32_t shim_before = bench.read_count(asl::kCntShimBad, "SHIM_BAD before the bad arrivals");
  int bad_lanes = 0;
  int64_t a = env.cycle();
  for (int lane = 0; lane < kLanes; lane++) {
    if (lane != 0 && !env.chance(0.5)) continue;
    static const uint32_t kBadVersions[] = {0, 1, 3};
    uint32_t version = kBadVersions[env.rand_below(3)];
    if (lane == 3) version = 0;
    uint16_t leaf = static_cast<uint16_t>(env.rand_below(1024));
    uint32_t low  = env.rand_below(1u << 9);
    bench.arr[lane] = asl::shim_word(leaf, low & 0x3F, (low >> 6) & 7, asl::kShimPair, 0, version);
    bad_lanes++;
  }
  // the count read takes its data exactly four cycles after the arrivals
  env.tick();
  env.run(asl::kCountSeen - 2);
  int64_t t = 0;
  uint32_t shim = bench.read_count(asl::kCntShimBad, "SHIM_BAD after the bad arrivals", &t);
  uint32_t want = shim_before + (env.cong() ? bad_lanes : 0);
  if (t != a + asl::kCountSeen)
    env.fail("SHIM_BAD read took its data in cycle " + std::to_string(t) + ", planned " +
             std::to_string(a + asl::kCountSeen));
  if (shim != want)
    env.fail("SHIM_BAD read taking its data 4 cycles after " + std::to_string(bad_lanes) + " bad arrivals in cycle " +
             std::to_string(a) + " is " + std::to_string(shim) + ", expected " + std::to_string(want));
  env.run(8);
  int64_t rise = bench.first_irq(a, env.cycle() - 1, 1);
  uint32_t irq = bench.read(reg::kIrqStatus, &t);
  bench.check_irq_follows(t, irq, kBitShimBad);
  if (!env.cong()) {
    if (rise >= 0 || (irq & kBitShimBad)) env.fail("SHIM_BAD raised in a build without congestion");
    bench.write(reg::kIrqStatus, 0x1FF);
    return env.finish("irq");
  }
  if (rise < 0 || !(irq & kBitShimBad)) {
    env.fail("SHIM_BAD not raised after a bad arrival in cycle " + std::to_string(a));
    bench.write(reg::kIrqStatus, 0x1FF);
    return env.finish("irq");
  }
  if (rise < a + 2) env.fail("irq rose in cycle " + std::to_string(rise) + " for an arrival in cycle " + std::to_string(a));
  bench.expect_irq_span(a, rise - 1, 0, "before the bad arrival set its bit");
  // the bit holds from rise-1, so the set happened in cycle rise-2
  int64_t lag = rise - 2 - a;
  printf("irq: bad arrival in cycle %lld, irq high from %lld, set in arrival cycle + %lld\n",
         static_cast<long long>(a), static_cast<long long>(rise), static_cast<long long>(lag));
  bench.clear_and_check(kBitShimBad, "SHIM_BAD clear");

  // a W1C in the cycle of a set leaves the bit set; one cycle either side does not
  for (int offset : {0, -1, 1, 0}) {
    bench.arr[1] = asl::shim_word(0, 0, 0, asl::kShimPair, 0, 3);
    env.tick();
    env.run(10);
    a              = env.cycle() + 4;
    int64_t x      = a + lag;  // cycle of the set
    int64_t w_plan = x + offset;
    while (env.cycle() <= x + 6) {
      if (env.cycle() == a) bench.arr[2] = asl::shim_word(0, 0, 0, asl::kShimPair, 0, 1);
      if (env.cycle() == w_plan - 1) env.apb_start(true, reg::kIrqStatus, kBitShimBad, 0xF);
      env.tick();
    }
    std::string what = "W1C in the set cycle " + std::string(offset == 0 ? "+0" : offset < 0 ? "-1" : "+1");
    for (int64_t cy = x - 2; cy <= x + 5; cy++) {
      int level = 1;
      if (offset == -1 && cy == x + 1) level = 0;
      if (offset == 1 && cy >= x + 3) level = 0;
      bench.expect_irq(cy, level, what);
    }
    bench.write(reg::kIrqStatus, 0x1FF);
    env.run(4);
  }
  env.run(60);
  bench.write(reg::kIrqStatus, 0x1FF);
  return env.finish("irq");
}

// -------------------------------------------------------------- tol_parity
// To-leaf entries and pointers are flipped in the macros. A flipped entry
// reads as unchanged, a pick that takes it answers without feedback and
// counts in TL_PERR, and a flipped pointer only moves later picks (section
// 8.6 and 8.7).
namespace {

uint32_t tol_byte(uint8_t metric, bool change) {
  uint32_t entry = (metric & 7u) | (change ? 8u : 0u);
  return entry | (static_cast<uint32_t>(__builtin_popcount(entry) & 1) << 7);
}

}  // namespace

bool test_tol_parity(Env& env) {
  Bench bench(env);
  if (!env.cong()) {
    env.fail("tol_parity needs the full build");
    return env.finish("tol_parity");
  }
  start_block(env);
  bench.load = 0.0;
  if (!bench.attach()) return env.finish("tol_parity");
  std::map<int64_t, uint32_t> answers;
  env.on_response = [&answers](Env& e, int lane, uint32_t word, const asl::PickTrace*) {
    if (lane == 0) answers[e.cycle() - asl::kPickLatency] = word;
  };
  const uint32_t kBitTlPerr = 1u << asl::kIrqTlPerr;
  env.apb_write(reg::kCtrl, 1);
  env.apb_write(reg::kLeafId, env.rand_below(1024));
  bench.write(reg::kIrqEnable, kBitTlPerr);
  env.wait_init_done();

  std::vector<uint16_t> leaves(asl::kLeaves);
  for (int i = 0; i < asl::kLeaves; i++) leaves[i] = static_cast<uint16_t>(i);
  std::shuffle(leaves.begin(), leaves.end(), env.rng);
  size_t next_leaf = 0;

  auto arrive = [&](int lane, uint16_t leaf, uint8_t tag, uint8_t metric) {
    bench.arr[lane] = asl::shim_none(leaf, tag, metric);
  };
  auto pick = [&](uint16_t leaf) {
    int64_t accepted = env.cycle();
    env.queue_pick(0, leaf, static_cast<uint8_t>(env.rand_below(kUplinks)));
    env.run(asl::kPickLatency + 4);
    auto found = answers.find(accepted);
    if (found == answers.end()) {
      env.fail("tol_parity: no response to the pick of cycle " + std::to_string(accepted));
      return 0u;
    }
    return found->second;
  };
  auto fields = [](uint32_t word) {
    return "kind " + std::to_string(asl::shim_kind(word)) + " tag " + std::to_string(asl::shim_ftag(word)) +
           " metric " + std::to_string(asl::shim_fmetric(word));
  };

  // entry flips
  uint32_t perr_expected = bench.read_count(asl::kCntTlPerr, "tol_parity start");
  for (int round = 0; round < 12; round++) {
    uint16_t leaf = leaves[next_leaf++];
    int moves     = static_cast<int>(env.rand_below(64));
    for (int i = 0; i < moves; i++) env.queue_pick(0, leaf, 0);
    env.run(moves + 12);
    uint8_t e = env.model().tol_pointer(leaf);
    if (e != moves)
      env.fail("round " + std::to_string(round) + ": pointer " + std::to_string(e) + " after " +
               std::to_string(moves) + " refreshes of an empty row");
    uint8_t other = static_cast<uint8_t>((e + 1 + env.rand_below(62)) & 0x3F);
    bool second   = round % 3 == 2;
    uint8_t metric = static_cast<uint8_t>(1 + env.rand_below(7));
    arrive(0, leaf, e, metric);
    if (second) arrive(1, leaf, other, 4);
    env.run(20);

    std::string ram = tol_ram(leaf & 7, e >> 3);
    uint64_t word   = 0;
    if (!read_word(ram, leaf >> 3, word)) {
      env.fail("no VPI access to " + ram);
      break;
    }
    uint32_t stored = static_cast<uint32_t>(word >> (8 * (e & 7))) & 0xFF;
    if (stored != tol_byte(metric, true))
      env.fail("round " + std::to_string(round) + ": to-leaf entry leaf " + std::to_string(leaf) + " tag " +
               std::to_string(e) + " holds " + hex(stored) + ", expected " + hex(tol_byte(metric, true)));
    int bit = round == 0 ? 3 : round == 1 ? 7 : static_cast<int>(env.rand_below(8));
    write_word(ram, leaf >> 3, word ^ (1ull << (8 * (e & 7) + bit)));
    env.model().inject_tol_error(leaf, e);
    int64_t injected = env.cycle();
    env.run(10 + env.rand_below(40));
    bench.expect_irq_span(injected, env.cycle() - 1, 0, "entry flipped but not yet picked");

    // the flipped entry reads as unchanged: a refresh at the pointer takes it,
    // unless another entry has changed
    uint32_t answer = pick(leaf);
    if (second) {
      if (asl::shim_kind(answer) != asl::kShimPair || asl::shim_ftag(answer) != other)
        env.fail("round " + std::to_string(round) + ": pick with tag " + std::to_string(e) +
                 " flipped and tag " + std::to_string(other) + " changed answered " + fields(answer));
    } else {
      perr_expected++;
      if (asl::shim_kind(answer) != asl::kShimNone || asl::shim_payload(answer) != 0)
        env.fail("round " + std::to_string(round) + ": pick of flipped tag " + std::to_string(e) + " (bit " +
                 std::to_string(bit) + ") answered " + fields(answer) + ", expected kind none and a zero payload");
    }
    bool raised = !second;
    env.run(20);
    uint32_t perr = bench.read_count(asl::kCntTlPerr, "round " + std::to_string(round));
    if (perr != perr_expected)
      env.fail("round " + std::to_string(round) + ": TL_PERR " + std::to_string(perr) + ", expected " +
               std::to_string(perr_expected));
    int64_t taken   = 0;
    uint32_t status = bench.read(reg::kIrqStatus, &taken);
    if (((status & kBitTlPerr) != 0) != raised)
      env.fail("round " + std::to_string(round) + ": IRQ_STATUS " + hex(status) + (raised ? " after" : " without") +
               " a pick of a flipped entry since the last clear");
    bench.check_irq_follows(taken, status, kBitTlPerr);
    if (status & kBitTlPerr) bench.clear_and_check(kBitTlPerr, "TL_PERR clear");

    // an arrival rewrites the entry with good parity
    uint8_t fresh = static_cast<uint8_t>(env.rand_below(8));
    arrive(2, leaf, e, fresh);
    env.run(10);
    answer = pick(leaf);
    if (!second && (asl::shim_kind(answer) != asl::kShimPair || asl::shim_ftag(answer) != e ||
                    asl::shim_fmetric(answer) != fresh))
      env.fail("round " + std::to_string(round) + ": pick after the rewrite answered " + fields(answer) +
               ", expected tag " + std::to_string(e) + " metric " + std::to_string(fresh));
    env.run(20);
  }

  // pointer flips
  for (int round = 0; round < 8; round++) {
    uint16_t leaf = leaves[next_leaf++];
    pick(leaf);
    env.run(20);
    std::string ram = pointer_ram(leaf & 7);
    uint64_t word   = 0;
    if (!read_word(ram, leaf >> 3, word)) {
      env.fail("no VPI access to " + ram);
      break;
    }
    uint8_t pointer = env.model().tol_pointer(leaf);
    if ((word & 0x3F) != pointer)
      env.fail("pointer round " + std::to_string(round) + ": leaf " + std::to_string(leaf) + " pointer word " +
               hex(word) + ", expected " + std::to_string(pointer));
    int bit = static_cast<int>(env.rand_below(6));
    write_word(ram, leaf >> 3, word ^ (1ull << bit));
    env.model().inject_tol_pointer(leaf, static_cast<uint8_t>(pointer ^ (1u << bit)));
    env.run(5);
    uint32_t answer = pick(leaf);
    uint8_t want    = static_cast<uint8_t>(pointer ^ (1u << bit));
    if (asl::shim_kind(answer) != asl::kShimPair || asl::shim_ftag(answer) != want)
      env.fail("pointer round " + std::to_string(round) + ": pick after pointer flip " + std::to_string(pointer) +
               " -> " + std::to_string(want) + " answered " + fields(answer));
  }
  env.on_response = nullptr;
  printf("tol_parity: %u picks of flipped entries\n", perr_expected);
  return env.finish("tol_parity");
}

}  // namespace tb
