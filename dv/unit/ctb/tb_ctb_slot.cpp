// ============================================================================
// tb_ctb_slot.cpp : to-leaf pointer words and skew result slots against a
// model from the specification (sections 8.6, 8.7 and 12.3 to 12.4)
// ============================================================================
// The table is driven from its ports, without the pick port, so pointer
// writes come in any pattern: every cycle on one bank, on the row of a
// waiting result or not, with pend_clr set or clear.

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vasl_ctb.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes
static const int kBanks = 8;
static const int kRows = 128;
static const int kLeaves = 1024;
static const int kRowW = 7;
static const int kPwW = 23;
static const int kPickW = 10;
static const int kClearFirst = 5;
static const int kInitCycles = 2048;
static const long kNever = -100;

// Pointer word: pointer 5:0, count 9:6, pending 10, result 18:11, shift
// 21:19, parity 22 even over 22:11.
static const uint32_t kPickMask = (1u << kPickW) - 1;
static const uint32_t kPendBit = 1u << 10;

struct Slot {
  bool valid = false;
  int leaf = 0, value = 0, shift = 0;
};

class Model {
 public:
  uint32_t pw[kLeaves] = {};
  long res_written[kLeaves];
  Slot slot[kBanks];
  long merges = 0, alone = 0, lost = 0, pend_clears = 0, pend_cancels = 0, waits = 0;

  Model() {
    for (int l = 0; l < kLeaves; ++l) res_written[l] = kNever;
  }

  void store(long c, int b) {
    Slot& s = slot[b];
    uint32_t hi = static_cast<uint32_t>(s.value & 255) | static_cast<uint32_t>(s.shift & 7) << 8;
    hi |= static_cast<uint32_t>(__builtin_parity(hi)) << 11;
    pw[s.leaf] = (pw[s.leaf] & kPickMask) | kPendBit | hi << 11;
    res_written[s.leaf] = c;
    s.valid = false;
  }

  // One cycle of the write ports; returns true when a result was lost.
  bool step(long c, bool clear, int clear_row, const bool wen[], const int row[],
            const uint32_t value[], const bool pclr[], bool rv, int rl, int rval, int rsh) {
    if (clear) {
      for (int b = 0; b < kBanks; ++b) {
        pw[clear_row * kBanks + b] = 0;
        slot[b].valid = false;
      }
      return false;
    }
    for (int b = 0; b < kBanks; ++b) {
      Slot& s = slot[b];
      if (wen[b]) {
        int leaf = row[b] * kBanks + b;
        pw[leaf] = (pw[leaf] & ~kPickMask) | (value[b] & kPickMask);
        if (s.valid && s.leaf == leaf) {
          store(c, b);
          ++merges;
        } else {
          if (pclr[b]) {
            long w = res_written[leaf];
            if (w >= c - 3 && w <= c - 1) {
              ++pend_cancels;
            } else {
              pw[leaf] &= ~kPendBit;
              ++pend_clears;
            }
          }
          if (s.valid) ++waits;
        }
      } else if (s.valid) {
        store(c, b);
        ++alone;
      }
    }
    bool lost_here = false;
    if (rv) {
      Slot& s = slot[rl % kBanks];
      if (s.valid && s.leaf != rl) {
        lost_here = true;
        ++lost;
      }
      s.valid = true;
      s.leaf = rl;
      s.value = rval;
      s.shift = rsh;
    }
    return lost_here;
  }

  void reset() {
    for (int b = 0; b < kBanks; ++b) slot[b].valid = false;
    for (int l = 0; l < kLeaves; ++l) res_written[l] = kNever;
  }
};

static uint32_t wide_field(const uint32_t* words, int lsb, int width) {
  uint64_t pair = words[lsb / 32];
  if ((lsb % 32) + width > 32) pair |= static_cast<uint64_t>(words[lsb / 32 + 1]) << 32;
  return static_cast<uint32_t>((pair >> (lsb % 32)) & ((1ull << width) - 1));
}

// ---------------------------------------------------------------- test
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vasl_ctb>(context.get());

  int seed = 1;
  long cycles = 80000;
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg[0]) seed = atoi(arg + 6);
  arg = context->commandArgsPlusMatch("cycles=");
  if (arg[0]) cycles = atol(arg + 8);
  std::mt19937_64 rng(seed);
  auto pct = [&](int p) { return static_cast<int>(rng() % 100) < p; };

  static Model model;
  // A few leaves in each bank, so results meet pointer writes of their own
  // leaf and of others.
  std::vector<int> pool;
  for (int i = 0; i < 24; ++i) pool.push_back(static_cast<int>(rng() % kLeaves));
  const long inits[] = {30000};
  const long reset_at = 55000;

  long init_start = 0;
  std::map<long, bool> lost_at;
  std::map<long, std::vector<std::pair<int, uint32_t>>> reads;  // by cycle of the data
  long errors = 0, read_checks = 0, lost_seen = 0, results = 0;
  int busy_bank = 0;

  auto error = [&](long cycle, const char* what, long got, long want) {
    if (errors < 20) printf("cycle %ld: %s %lx expected %lx\n", cycle, what, got, want);
    ++errors;
  };

  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();

  for (long cycle = -3; cycle < cycles; ++cycle) {
    bool reset = cycle < 0 || (cycle >= reset_at && cycle < reset_at + 3);
    if (cycle == reset_at + 3) init_start = cycle;
    for (long f : inits) {
      if (cycle == f) init_start = cycle;
    }
    long since = cycle - init_start;
    bool clr_en = since >= 3 && since < 3 + kInitCycles;
    int clr_row = clr_en ? static_cast<int>(since - 3) : static_cast<int>(rng() % kInitCycles);
    bool clear = clr_en && clr_row >= kClearFirst && clr_row < kClearFirst + kRows;
    bool quiet = cycle < kClearFirst + kRows + 8;

    // One bank at a time takes a pointer write in most cycles, which holds
    // its slot back.
    if (rng() % 400 == 0) busy_bank = static_cast<int>(rng() % kBanks);
    bool wen[kBanks] = {}, pclr[kBanks] = {}, ren[kBanks] = {};
    int row[kBanks] = {}, rrow[kBanks] = {};
    uint32_t value[kBanks] = {};
    for (int b = 0; b < kBanks; ++b) {
      wen[b] = pct(b == busy_bank ? 90 : 15);
      int leaf = pool[rng() % pool.size()];
      row[b] = pct(70) ? leaf / kBanks : static_cast<int>(rng() % kRows);
      value[b] = static_cast<uint32_t>(rng()) & kPickMask;
      pclr[b] = wen[b] && pct(40);
      ren[b] = pct(60);
      rrow[b] = pct(70) ? pool[rng() % pool.size()] / kBanks : static_cast<int>(rng() % kRows);
    }
    bool rv = pct(15);
    int rl = pct(85) ? pool[rng() % pool.size()] : static_cast<int>(rng() % kLeaves);
    int rval = static_cast<int>(rng() % 256), rsh = static_cast<int>(rng() % 8);
    if (reset || quiet) {
      for (int b = 0; b < kBanks; ++b) wen[b] = ren[b] = pclr[b] = false;
      rv = false;
    }
    // No result is presented in an init's clear window (section 12.4).
    if (clear) rv = false;

    // ---- drive
    top->rst_n = reset ? 0 : 1;
    top->age_clr_en = clr_en;
    top->age_clr_row = static_cast<uint16_t>(clr_row);
    uint32_t wenb = 0, pclrb = 0, renb = 0;
    uint64_t rowb = 0, rrowb = 0;
    uint32_t* pv = top->fbtx_tl_ptr_value.data();
    for (int w = 0; w < 3; ++w) pv[w] = 0;
    for (int b = 0; b < kBanks; ++b) {
      wenb |= (wen[b] ? 1u : 0u) << b;
      pclrb |= (pclr[b] ? 1u : 0u) << b;
      renb |= (ren[b] ? 1u : 0u) << b;
      rowb |= static_cast<uint64_t>(row[b]) << (b * kRowW);
      rrowb |= static_cast<uint64_t>(rrow[b]) << (b * kRowW);
      for (int i = 0; i < kPickW; ++i) {
        int pos = b * kPickW + i;
        pv[pos / 32] |= ((value[b] >> i) & 1u) << (pos % 32);
      }
    }
    top->fbtx_tl_ptr_wen = wenb;
    top->fbtx_tl_ptr_row = rowb;
    top->fbtx_tl_pend_clr = pclrb;
    top->fbtx_tl_rd_en = renb;
    top->fbtx_tl_rd_row = rrowb;
    top->skew_res_valid = rv;
    top->skew_res_leaf = rl;
    top->skew_res_value = rval;
    top->skew_res_shift = rsh;
    top->clk = 0;
    top->eval();

    // ---- outputs: read data of the reads of the previous cycle, lost event
    if (!reset) {
      auto it = reads.find(cycle);
      if (it != reads.end()) {
        const uint32_t* rp = top->ctb_tl_rd_ptr.data();
        for (auto& r : it->second) {
          uint32_t got = wide_field(rp, r.first * kPwW, kPwW);
          if (got != r.second) error(cycle, "pointer word", got, r.second);
          ++read_checks;
        }
      }
      bool want = lost_at.count(cycle - 2) && lost_at[cycle - 2];
      if (top->ctb_ev_lost != (want ? 1 : 0)) error(cycle, "lost event", top->ctb_ev_lost, want);
      if (want) ++lost_seen;
    }

    // ---- model: reads see the words before this cycle's writes
    if (reset) {
      model.reset();
      lost_at.clear();
      reads.clear();
    } else {
      std::vector<std::pair<int, uint32_t>> rd;
      for (int b = 0; b < kBanks; ++b) {
        if (ren[b]) rd.push_back({b, model.pw[rrow[b] * kBanks + b]});
      }
      if (!rd.empty() && !quiet) reads[cycle + 1] = rd;
      if (rv) ++results;
      lost_at[cycle] = model.step(cycle, clear, clr_row - kClearFirst, wen, row, value, pclr, rv,
                                  rl, rval, rsh);
      reads.erase(cycle - 4);
      lost_at.erase(cycle - 4);
    }

    top->clk = 1;
    top->eval();
  }
  top->final();

  printf("cycles %ld results %ld merged %ld alone %ld waited %ld lost %ld (seen %ld) pending "
         "clears %ld cancelled %ld read checks %ld errors %ld\n",
         cycles, results, model.merges, model.alone, model.waits, model.lost, lost_seen,
         model.pend_clears, model.pend_cancels, read_checks, errors);
  bool ok = errors == 0 && model.merges > 0 && model.alone > 0 && model.waits > 0 &&
            model.lost > 0 && model.pend_clears > 0 && model.pend_cancels > 0 && read_checks > 0;
  printf(ok ? "TEST PASS\n" : "TEST FAIL\n");
  return ok ? 0 : 1;
}
