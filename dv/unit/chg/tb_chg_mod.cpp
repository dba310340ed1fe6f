// ============================================================================
// tb_chg_mod.cpp : remap modulo against the remainder operator
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <vector>

#include "Vasl_chg_mod.h"
#include "verilated.h"

namespace {

constexpr uint32_t kPaths = 64;
constexpr uint32_t kWeightMax = 15;
constexpr uint32_t kSumMax = kPaths * kWeightMax;
constexpr uint32_t kDividends = 1u << 16;
constexpr int kLatency = 3;
constexpr int kSampledPerSum = 4096;

struct Vector {
  uint32_t dividend;
  uint32_t wsum;
};

// Edge dividends of one divisor: 0, the ends of the range, and each multiple
// of the divisor with its neighbours.
void AddEdges(uint32_t wsum, std::vector<Vector>* vectors) {
  for (uint32_t dividend : {0u, 1u, wsum - 1, wsum, wsum + 1, kDividends - 2, kDividends - 1})
    if (dividend < kDividends) vectors->push_back({dividend, wsum});
  for (uint32_t multiple = wsum; multiple < kDividends; multiple += wsum) {
    vectors->push_back({multiple - 1, wsum});
    vectors->push_back({multiple, wsum});
    if (multiple + 1 < kDividends) vectors->push_back({multiple + 1, wsum});
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vasl_chg_mod>(context.get());

  // ---------------------------------------------------------------- stimulus
  // The default is every dividend against every total weight from 0 to the
  // maximum, with the total changing fastest so that each cycle divides by a
  // new value. +sampled runs the edges and a fixed-seed random set instead.
  bool sampled = false;
  for (int i = 1; i < argc; ++i)
    if (std::strcmp(argv[i], "+sampled") == 0) sampled = true;

  std::vector<Vector> vectors;
  uint64_t total = uint64_t(kDividends) * (kSumMax + 1);
  if (sampled) {
    std::mt19937 rng(0x6d6f64u);
    for (uint32_t wsum = 0; wsum <= kSumMax; ++wsum) {
      if (wsum != 0) AddEdges(wsum, &vectors);
      for (int i = 0; i < kSampledPerSum; ++i) vectors.push_back({uint32_t(rng() % kDividends), wsum});
    }
    total = vectors.size();
  }

  auto vector_at = [&](uint64_t index) -> Vector {
    if (sampled) return vectors[index];
    return {uint32_t(index / (kSumMax + 1)), uint32_t(index % (kSumMax + 1))};
  };

  // ---------------------------------------------------------------- run
  Vector pipe[kLatency] = {};
  uint64_t checked = 0;
  uint64_t zero_checked = 0;
  uint64_t errors = 0;
  std::vector<uint64_t> per_sum(kSumMax + 1, 0);

  dut->clk = 0;
  dut->eval();
  for (uint64_t cycle = 0; cycle < total + kLatency - 1; ++cycle) {
    const Vector in = cycle < total ? vector_at(cycle) : Vector{0, 0};
    dut->chg_div_s11 = in.dividend;
    dut->chg_wsum_s11 = in.wsum;
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();

    for (int i = kLatency - 1; i > 0; --i) pipe[i] = pipe[i - 1];
    pipe[0] = in;
    if (cycle + 1 < kLatency) continue;

    // ---------------------------------------------------------------- check
    const Vector& v = pipe[kLatency - 1];
    const uint32_t part = dut->chg_part_s14;
    bool good;
    if (v.wsum == 0) {
      good = part == 0;
      ++zero_checked;
    } else {
      good = part % v.wsum == v.dividend % v.wsum && part < 2 * v.wsum;
    }
    if (!good) {
      if (errors < 10)
        std::printf("ERROR W %u dividend %u: part %u, expected %s %u\n", v.wsum, v.dividend, part,
                    v.wsum == 0 ? "exactly" : "below 2W and congruent to",
                    v.wsum == 0 ? 0 : v.dividend % v.wsum);
      ++errors;
    }
    ++per_sum[v.wsum];
    ++checked;
  }
  dut->final();

  // ---------------------------------------------------------------- summary
  uint32_t sums_seen = 0;
  uint64_t fewest = UINT64_MAX;
  for (uint32_t wsum = 0; wsum <= kSumMax; ++wsum) {
    if (per_sum[wsum] != 0) ++sums_seen;
    fewest = std::min(fewest, per_sum[wsum]);
  }
  std::printf("%s: checked %llu vectors (%llu with W = 0), %u divisors from 0 to %u, "
              "at least %llu dividends each, %llu errors\n",
              sampled ? "sampled" : "exhaustive", (unsigned long long)checked,
              (unsigned long long)zero_checked, sums_seen, kSumMax, (unsigned long long)fewest,
              (unsigned long long)errors);
  if (errors != 0 || checked != total || sums_seen != kSumMax + 1) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
