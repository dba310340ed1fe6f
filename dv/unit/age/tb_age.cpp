// ============================================================================
// tb_age.cpp : asl_age against a cycle model of the timebase and init
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>

#include "Vasl_age.h"
#include "verilated.h"

static const uint64_t NS_MASK = (1ull << 40) - 1;

// ---------------------------------------------------------------- reference model
struct Model {
  uint64_t time = 0;
  unsigned quant = 6;
  int64_t last_start = 0;
  std::deque<int64_t> starts;
  bool window = false;
  unsigned t0 = 0;
  unsigned ticks = 0;
  unsigned epoch = 0;

  void reset() {
    time = 0;
    quant = 6;
    last_start = 0;
    starts.clear();
    window = false;
    t0 = 0;
    ticks = 0;
    epoch = 0;
  }
  unsigned stamp() const { return (unsigned)(((time >> 16) >> quant) & 0xFFF); }
};

struct Expect {
  unsigned now, epoch, row;
  bool busy, window, seed, clr, done;
};

struct Tb {
  VerilatedContext ctx;
  Vasl_age* dut;
  Model m;
  int64_t cycle = 0;  // cycle number since the last reset
  uint64_t total = 0;
  int errors = 0;
  unsigned prev_quantum = 6;
  bool prev_busy = true;
  std::mt19937_64 rng;

  // coverage
  unsigned inits = 0, windows_opened = 0, windows_closed = 0, epoch_steps = 0, ticks_seen = 0;
  unsigned quant_used[16] = {};

  Tb(int argc, char** argv) : rng(0xA5E0017ull) {
    ctx.commandArgs(argc, argv);
    dut = new Vasl_age(&ctx);
  }

  void error(const char* what, unsigned got, unsigned exp) {
    if (errors < 20) printf("ERROR cycle %lld: %s = 0x%x, expected 0x%x\n", (long long)cycle, what, got, exp);
    errors++;
  }

  void reset(unsigned cycles) {
    dut->rst_n = 0;
    dut->csr_flush = 0;
    for (unsigned i = 0; i < cycles; i++) {
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
    }
    dut->clk = 0;
    dut->eval();
    dut->rst_n = 1;
    dut->eval();
    m.reset();
    cycle = 0;
    prev_busy = true;
  }

  // One cycle with the inputs already set. The flush pulse stands in for
  // asl_csr, which never raises it while an init runs.
  void step() {
    bool flush = dut->csr_flush;
    if (flush && prev_busy) error("test drove a flush while busy", 1, 0);
    if (flush && dut->csr_quantum != prev_quantum) error("test changed QUANTUM with a flush", 1, 0);

    // init start and quantum
    if (cycle == 0 || flush) {
      m.last_start = cycle;
      m.starts.push_back(cycle);
      if (m.starts.size() > 2) m.starts.pop_front();
      m.quant = cycle == 0 ? 6 : prev_quantum;
      inits++;
    }
    quant_used[m.quant & 15]++;

    Expect e;
    int64_t since = cycle - m.last_start;
    e.now = m.stamp();
    e.busy = since <= 2047;
    e.seed = since == 0;
    e.done = since == 2048;
    e.clr = false;
    e.row = 0;
    for (int64_t s : m.starts) {
      int64_t k = cycle - s;
      if (k >= 3 && k <= 2050) {
        e.clr = true;
        e.row = (unsigned)(k - 3);
      }
    }
    if (since < 2048) {
      m.window = false;
    } else if (since == 2048) {
      m.window = true;
      m.t0 = e.now;
      windows_opened++;
    } else if (m.window) {
      m.window = ((e.now - m.t0) & 0xFFF) <= dut->csr_gap;
      if (!m.window) windows_closed++;
    }
    e.window = m.window;
    e.epoch = m.epoch;

    dut->clk = 0;
    dut->eval();
    if (dut->age_now_q != e.now) error("age_now_q", dut->age_now_q, e.now);
    if (dut->age_init_busy != e.busy) error("age_init_busy", dut->age_init_busy, e.busy);
    if (dut->age_seed_load != e.seed) error("age_seed_load", dut->age_seed_load, e.seed);
    if (dut->age_ev_init_done != e.done) error("age_ev_init_done", dut->age_ev_init_done, e.done);
    if (dut->age_clr_en != e.clr) error("age_clr_en", dut->age_clr_en, e.clr);
    if (e.clr && dut->age_clr_row != e.row) error("age_clr_row", dut->age_clr_row, e.row);
    uint32_t clr_lanes = e.clr ? 0xF : 0;
    uint32_t clr_banks = e.clr ? 0xFFFFFFFFu : 0;
    if (dut->age_clr_lane != clr_lanes) error("age_clr_lane", dut->age_clr_lane, clr_lanes);
    if (dut->age_clr_bank != clr_banks) error("age_clr_bank", dut->age_clr_bank, clr_banks);
    for (unsigned i = 0; e.clr && i < 4; i++) {
      uint32_t copy = (dut->age_clr_lane_row >> (11 * i)) & 0x7FF;
      if (copy != e.row) error("age_clr_lane_row", copy, e.row);
    }
    if (dut->age_window != e.window) error("age_window", dut->age_window, e.window);
    if (dut->age_rmt_epoch != e.epoch) error("age_rmt_epoch", dut->age_rmt_epoch, e.epoch);

    // timebase, tick and epoch for the next cycle
    uint64_t next = (m.time + dut->csr_clk_period) & NS_MASK;
    bool tick = (((m.time >> 16) ^ (next >> 16)) >> 10) & 1;
    if (tick) ticks_seen++;
    unsigned period = dut->csr_age_period;
    if (tick && period != 0) {
      if (m.ticks + 1 >= period) {
        m.epoch = (m.epoch + 1) & 15;
        m.ticks = 0;
        epoch_steps++;
      } else {
        m.ticks++;
      }
    }
    m.time = next;
    prev_quantum = dut->csr_quantum;
    prev_busy = e.busy;

    dut->clk = 1;
    dut->eval();
    cycle++;
    total++;
  }

  unsigned rand(unsigned n) { return (unsigned)(rng() % n); }
};

int main(int argc, char** argv) {
  Tb tb(argc, argv);
  Vasl_age* d = tb.dut;

  d->clk = 0;
  d->csr_clk_period = 0x032000;
  d->csr_quantum = 6;
  d->csr_gap = 16;
  d->csr_age_period = 100;
  d->csr_flush = 0;

  // ---------------------------------------------------------------- init after reset
  tb.reset(5);
  for (int i = 0; i < 3000; i++) tb.step();
  printf("init after reset: %llu cycles, %d errors\n", (unsigned long long)tb.total, tb.errors);

  // ---------------------------------------------------------------- every quantum, several periods
  const uint32_t periods[] = {0x032000, 0x000001, 0x010000, 0x0FFFFF, 0xFFFFFF, 0x123457, 0x04A3D7};
  for (unsigned q = 6; q <= 12; q++) {
    for (uint32_t p : periods) {
      d->csr_clk_period = p;
      d->csr_quantum = q;
      d->csr_gap = 1 + tb.rand(40);
      d->csr_age_period = tb.rand(4);
      tb.step();
      while (tb.prev_busy) tb.step();
      d->csr_flush = 1;
      tb.step();
      d->csr_flush = 0;
      unsigned run = 2100 + tb.rand(3000);
      for (unsigned i = 0; i < run; i++) tb.step();
    }
  }
  printf("quantum and period sweep: %llu cycles, %d errors\n", (unsigned long long)tb.total, tb.errors);

  // ---------------------------------------------------------------- random configuration changes
  for (int i = 0; i < 400000; i++) {
    unsigned r = tb.rand(10000);
    if (r < 4) d->csr_clk_period = periods[tb.rand(7)];
    else if (r < 6) d->csr_clk_period = 1 + tb.rand(0xFFFFFF);
    if (r >= 10 && r < 30) d->csr_gap = tb.rand(4) == 0 ? 1 + tb.rand(3072) : 1 + tb.rand(24);
    if (r >= 30 && r < 45) {
      unsigned a = tb.rand(6);
      d->csr_age_period = a == 0 ? 0 : a == 1 ? 100 : a == 2 ? 1 + tb.rand(65535) : 1 + tb.rand(6);
    }
    if (r >= 45 && r < 50) d->csr_quantum = 6 + tb.rand(7);
    bool may_flush = !tb.prev_busy && d->csr_quantum == tb.prev_quantum;
    d->csr_flush = may_flush && r >= 50 && r < 53;
    tb.step();
    d->csr_flush = 0;
  }
  printf("random run: %llu cycles, %d errors\n", (unsigned long long)tb.total, tb.errors);

  // ---------------------------------------------------------------- flush as soon as allowed
  d->csr_clk_period = 0x032000;
  for (int k = 0; k < 3; k++) {
    while (tb.prev_busy) tb.step();
    d->csr_flush = 1;
    tb.step();
    d->csr_flush = 0;
  }
  for (int i = 0; i < 2200; i++) tb.step();

  // ---------------------------------------------------------------- reset in mid-init and mid-window
  for (int i = 0; i < 700; i++) tb.step();
  tb.reset(3);
  for (int i = 0; i < 2300; i++) tb.step();
  tb.reset(1);
  for (int i = 0; i < 2600; i++) tb.step();
  printf("resets: %llu cycles, %d errors\n", (unsigned long long)tb.total, tb.errors);

  printf("inits %u, windows opened %u closed %u, ticks %u, epoch steps %u\n", tb.inits,
         tb.windows_opened, tb.windows_closed, tb.ticks_seen, tb.epoch_steps);
  bool covered = tb.windows_closed > 10 && tb.epoch_steps > 100;
  for (unsigned q = 6; q <= 12; q++) {
    if (tb.quant_used[q] == 0) covered = false;
  }
  if (!covered) {
    printf("ERROR coverage goal missed\n");
    tb.errors++;
  }
  d->final();
  if (tb.errors) {
    printf("TEST FAIL %d errors\n", tb.errors);
    return 1;
  }
  printf("TEST PASS\n");
  return 0;
}
