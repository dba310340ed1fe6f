// ============================================================================
// tb_dre.cpp : estimator testbench against a cycle model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>

#include "Vasl_dre.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes
static const int kLanes = 4;
static const int kUplinks = 64;
static const int kThresholds = 7;
static const int kUplinkW = 6;
static const int kLenW = 14;
static const int kThrW = 28;
static const int kMetricW = 3;
static const int kSpeedW = 2;
static const uint32_t kCountMax = (1u << 24) - 1;
static const uint32_t kBytesMax = (1u << kLenW) - 1;
static const uint32_t kThrMax = (1u << kThrW) - 1;

// ---------------------------------------------------------------- wide fields
template <class W>
static void put_field(W& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      wide[pos / 32] |= mask;
    } else {
      wide[pos / 32] &= ~mask;
    }
  }
}

template <class W>
static uint64_t get_field(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    value |= static_cast<uint64_t>((wide[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

// ---------------------------------------------------------------- stimulus of one cycle
struct Cycle {
  uint8_t valid = 0;
  uint8_t uplink[kLanes] = {};
  uint16_t bytes[kLanes] = {};
  uint8_t shift = 4;
  uint32_t thr[kThresholds] = {};
  uint8_t speed[kUplinks] = {};
};

// ---------------------------------------------------------------- model
// Counts, decay and quantizer as in the estimator rules: events of cycle c-1
// are added in cycle c, port c mod 64 decays and is quantized in cycle c.
class Model {
 public:
  uint32_t count[kUplinks];
  uint8_t metric[kUplinks];
  uint32_t pending[kUplinks];
  int port = 0;
  uint64_t saturations = 0;
  uint64_t level_hits[4][8] = {};
  uint64_t shift_hits[16] = {};
  uint64_t equal_hits = 0;

  Model() { reset(); }

  void reset() {
    memset(count, 0, sizeof(count));
    memset(metric, 0, sizeof(metric));
    memset(pending, 0, sizeof(pending));
    port = 0;
  }

  // Value that the decaying port is quantized from in this cycle.
  uint64_t scaled(const Cycle& in) const {
    uint32_t left = count[port] - (count[port] >> in.shift);
    return static_cast<uint64_t>(left) << in.speed[port];
  }

  void step(const Cycle& in) {
    int r = port;
    uint32_t decay = count[r] >> in.shift;
    uint64_t scaled = static_cast<uint64_t>(count[r] - decay) << in.speed[r];
    int level = 0;
    for (int t = 0; t < kThresholds; ++t) {
      if (in.thr[t] <= scaled) ++level;
      if (in.thr[t] == scaled) ++equal_hits;
    }
    for (int p = 0; p < kUplinks; ++p) {
      int64_t next = static_cast<int64_t>(count[p]) - (p == r ? decay : 0) + pending[p];
      if (next > kCountMax) {
        next = kCountMax;
        ++saturations;
      }
      count[p] = static_cast<uint32_t>(next);
    }
    metric[r] = static_cast<uint8_t>(level);
    ++level_hits[in.speed[r]][level];
    ++shift_hits[in.shift];
    memset(pending, 0, sizeof(pending));
    for (int lane = 0; lane < kLanes; ++lane) {
      if ((in.valid >> lane) & 1) pending[in.uplink[lane]] += in.bytes[lane];
    }
    port = (port + 1) % kUplinks;
  }
};

// ---------------------------------------------------------------- harness
class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed)
      : dut_(new Vasl_dre(context)), rng_(seed) {}

  ~Bench() { dut_->final(); }

  std::mt19937_64& rng() { return rng_; }
  uint64_t errors() const { return errors_; }
  uint64_t cycles() const { return cycle_; }
  Model& model() { return model_; }

  uint64_t rand_below(uint64_t limit) { return rng_() % limit; }

  void drive(const Cycle& in) {
    dut_->tx_valid = in.valid;
    uint32_t uplinks = 0;
    uint64_t bytes = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      uplinks |= static_cast<uint32_t>(in.uplink[lane]) << (lane * kUplinkW);
      bytes |= static_cast<uint64_t>(in.bytes[lane]) << (lane * kLenW);
    }
    dut_->tx_uplink = uplinks;
    dut_->tx_bytes = bytes;
    dut_->csr_dre_shift = in.shift;
    for (int t = 0; t < kThresholds; ++t) put_field(dut_->csr_dre_thr, t * kThrW, kThrW, in.thr[t]);
    for (int p = 0; p < kUplinks; ++p) put_field(dut_->csr_speed, p * kSpeedW, kSpeedW, in.speed[p]);
  }

  // Reset with random events on the pins, which must all be ignored.
  void reset(const Cycle& base, int cycles) {
    dut_->rst_n = 0;
    dut_->clk = 0;
    for (int i = 0; i < cycles; ++i) {
      Cycle noise = base;
      noise.valid = rand_below(16);
      for (int lane = 0; lane < kLanes; ++lane) {
        noise.uplink[lane] = rand_below(kUplinks);
        noise.bytes[lane] = rand_below(kBytesMax + 1);
      }
      drive(noise);
      dut_->eval();
      tick();
    }
    dut_->rst_n = 1;
    dut_->eval();
    model_.reset();
  }

  // One cycle: drive, compare every metric, advance the model, clock edge.
  void cycle(const Cycle& in) {
    drive(in);
    dut_->eval();
    for (int p = 0; p < kUplinks; ++p) {
      unsigned got = get_field(dut_->dre_metric, p * kMetricW, kMetricW);
      if (got != model_.metric[p]) {
        if (errors_ < 10) {
          printf("ERROR cycle %llu port %d metric %u expected %u (count %u)\n",
                 static_cast<unsigned long long>(cycle_), p, got, model_.metric[p],
                 model_.count[p]);
        }
        ++errors_;
      }
    }
    model_.step(in);
    tick();
    ++cycle_;
  }

 private:
  void tick() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }

  std::unique_ptr<Vasl_dre> dut_;
  std::mt19937_64 rng_;
  Model model_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
};

// ---------------------------------------------------------------- configuration patterns
enum class Thresholds { kEven, kUnsorted, kDuplicates, kZero, kMax, kSmall };

static void set_thresholds(Bench& bench, Cycle& in, Thresholds kind, uint32_t range) {
  for (int t = 0; t < kThresholds; ++t) {
    switch (kind) {
      case Thresholds::kEven:
        in.thr[t] = static_cast<uint32_t>((static_cast<uint64_t>(range) * (t + 1)) / 8);
        break;
      case Thresholds::kUnsorted:
        in.thr[t] = bench.rand_below(range + 1);
        break;
      case Thresholds::kDuplicates:
        in.thr[t] = (t < 4) ? range / 3 : range / 2;
        break;
      case Thresholds::kZero:
        in.thr[t] = 0;
        break;
      case Thresholds::kMax:
        in.thr[t] = kThrMax;
        break;
      case Thresholds::kSmall:
        in.thr[t] = t;
        break;
    }
  }
}

static void set_speeds(Bench& bench, Cycle& in, int code) {
  for (int p = 0; p < kUplinks; ++p) in.speed[p] = code < 0 ? bench.rand_below(4) : code;
}

static void no_events(Cycle& in) { in.valid = 0; }

static void random_events(Bench& bench, Cycle& in, unsigned percent, int hot_ports) {
  in.valid = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (bench.rand_below(100) < percent) in.valid |= 1 << lane;
    in.uplink[lane] = bench.rand_below(hot_ports);
    in.bytes[lane] = bench.rand_below(4) == 0 ? kBytesMax : bench.rand_below(kBytesMax + 1);
  }
}

// ---------------------------------------------------------------- directed phases
static void run_directed(Bench& bench) {
  Cycle in;
  set_speeds(bench, in, 0);
  set_thresholds(bench, in, Thresholds::kEven, 1u << 24);
  bench.reset(in, 4);

  // four events a cycle to one port, slow decay, so the count saturates
  in.shift = 15;
  for (int block = 0; block < 6; ++block) {
    int port = bench.rand_below(kUplinks);
    for (int i = 0; i < 700; ++i) {
      in.valid = 0xF;
      for (int lane = 0; lane < kLanes; ++lane) {
        in.uplink[lane] = port;
        in.bytes[lane] = (i % 5 == 0) ? bench.rand_below(kBytesMax + 1) : kBytesMax;
      }
      bench.cycle(in);
    }
  }

  // four events a cycle to four different ports
  in.shift = 4;
  for (int i = 0; i < 4000; ++i) {
    int base = bench.rand_below(kUplinks);
    in.valid = 0xF;
    for (int lane = 0; lane < kLanes; ++lane) {
      in.uplink[lane] = (base + lane * 17) % kUplinks;
      in.bytes[lane] = bench.rand_below(kBytesMax + 1);
    }
    bench.cycle(in);
  }

  // decay with several shifts, each followed by idle time
  const uint8_t shifts[] = {0, 1, 2, 3, 4, 6, 8, 12, 15};
  for (uint8_t shift : shifts) {
    in.shift = shift;
    for (int i = 0; i < 1500; ++i) {
      random_events(bench, in, 60, 16);
      bench.cycle(in);
    }
    for (int i = 0; i < 700; ++i) {
      no_events(in);
      bench.cycle(in);
    }
  }

  // shift changed every cycle
  for (int i = 0; i < 3000; ++i) {
    in.shift = bench.rand_below(16);
    random_events(bench, in, 70, kUplinks);
    bench.cycle(in);
  }

  // quantizer for every speed code against every threshold pattern
  const Thresholds patterns[] = {Thresholds::kEven,  Thresholds::kUnsorted,
                                 Thresholds::kDuplicates, Thresholds::kZero,
                                 Thresholds::kMax,   Thresholds::kSmall};
  const uint32_t ranges[] = {1u << 18, 1u << 22, 1u << 24, 1u << 26, 1u << 27};
  for (int code = -1; code < 4; ++code) {
    set_speeds(bench, in, code);
    for (Thresholds pattern : patterns) {
      for (uint32_t range : ranges) {
        set_thresholds(bench, in, pattern, range);
        in.shift = 2 + bench.rand_below(6);
        for (int i = 0; i < 400; ++i) {
          random_events(bench, in, 40 + (i / 100) * 20, 1 + (i % 64));
          bench.cycle(in);
        }
      }
    }
  }

  // thresholds on, just below and just above the quantized value
  set_speeds(bench, in, -1);
  for (int i = 0; i < 4000; ++i) {
    random_events(bench, in, 50, 8);
    in.shift = bench.rand_below(16);
    set_thresholds(bench, in, Thresholds::kUnsorted, 1u << 24);
    uint64_t value = bench.model().scaled(in);
    for (int t = 0; t < kThresholds; ++t) {
      int64_t offset = static_cast<int64_t>(bench.rand_below(3)) - 1;
      if (bench.rand_below(2) == 0) {
        int64_t thr = static_cast<int64_t>(value) + offset;
        in.thr[t] = static_cast<uint32_t>(thr < 0 ? 0 : thr);
      }
    }
    bench.cycle(in);
  }

  // reset under traffic, then traffic again
  bench.reset(in, 3);
  set_speeds(bench, in, -1);
  set_thresholds(bench, in, Thresholds::kEven, 1u << 22);
  for (int i = 0; i < 3000; ++i) {
    random_events(bench, in, 80, kUplinks);
    bench.cycle(in);
  }
}

// ---------------------------------------------------------------- random run
static void run_random(Bench& bench, uint64_t cycles) {
  Cycle in;
  set_speeds(bench, in, -1);
  set_thresholds(bench, in, Thresholds::kUnsorted, 1u << 24);
  bench.reset(in, 5);
  unsigned percent = 50;
  int hot = kUplinks;
  for (uint64_t i = 0; i < cycles; ++i) {
    if (bench.rand_below(1500) == 0) {
      percent = bench.rand_below(101);
      hot = 1 + bench.rand_below(kUplinks);
      in.shift = bench.rand_below(16);
    }
    if (bench.rand_below(2000) == 0) {
      static const Thresholds patterns[] = {Thresholds::kEven, Thresholds::kUnsorted,
                                            Thresholds::kDuplicates, Thresholds::kSmall};
      set_thresholds(bench, in, patterns[bench.rand_below(4)], 1u << (16 + bench.rand_below(12)));
    }
    if (bench.rand_below(500) == 0) in.speed[bench.rand_below(kUplinks)] = bench.rand_below(4);
    if (bench.rand_below(300) == 0) in.shift = bench.rand_below(16);
    if (bench.rand_below(400) == 0) in.thr[bench.rand_below(kThresholds)] = bench.rand_below(kThrMax);
    if (bench.rand_below(40000) == 0) bench.reset(in, 1 + bench.rand_below(4));
    random_events(bench, in, percent, hot);
    bench.cycle(in);
  }
}

// ---------------------------------------------------------------- coverage
static bool report_coverage(Bench& bench, bool need_all_levels) {
  Model& model = bench.model();
  bool ok = true;
  printf("saturations %llu\n", static_cast<unsigned long long>(model.saturations));
  if (model.saturations == 0) {
    printf("ERROR no saturated count\n");
    ok = false;
  }
  for (int code = 0; code < 4; ++code) {
    printf("speed %d levels:", code);
    for (int level = 0; level < 8; ++level) {
      printf(" %llu", static_cast<unsigned long long>(model.level_hits[code][level]));
      if (need_all_levels && model.level_hits[code][level] == 0) ok = false;
    }
    printf("\n");
  }
  printf("equal thresholds %llu\n", static_cast<unsigned long long>(model.equal_hits));
  if (need_all_levels && model.equal_hits == 0) ok = false;
  for (int shift = 0; shift < 16; ++shift) {
    if (model.shift_hits[shift] == 0) {
      printf("ERROR shift %d never used\n", shift);
      ok = false;
    }
  }
  if (!ok) printf("ERROR coverage goal missed\n");
  return ok;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string mode = "directed";
  uint32_t seed = 1;
  uint64_t cycles = 100000;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+mode=", 0) == 0) mode = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoul(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::strtoull(arg.c_str() + 8, nullptr, 0);
  }

  Bench bench(context.get(), seed);
  if (mode == "directed") {
    run_directed(bench);
  } else {
    run_random(bench, cycles);
  }

  bool covered = report_coverage(bench, true);
  printf("cycles %llu errors %llu\n", static_cast<unsigned long long>(bench.cycles()),
         static_cast<unsigned long long>(bench.errors()));
  if (bench.errors() != 0 || !covered) {
    printf("TEST FAIL dre %s\n", mode.c_str());
    return 1;
  }
  printf("TEST PASS dre %s\n", mode.c_str());
  return 0;
}
