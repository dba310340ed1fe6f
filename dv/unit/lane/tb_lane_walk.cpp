// ============================================================================
// tb_lane_walk.cpp : remap walk against the first-at-or-above rule
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vasl_lane_walk.h"
#include "verilated.h"

namespace {

constexpr int kUplinks = 64;
constexpr int kRandomVectors = 200000;
constexpr uint32_t kSeed = 0x77616c6bu;

// Lowest uplink of the vector at or above the start, else the lowest of the
// vector. An empty vector has no path, and the walk then gives 0.
int ReferenceWalk(uint64_t vec, int from) {
  for (int m = from; m < kUplinks; ++m)
    if ((vec >> m) & 1) return m;
  for (int m = 0; m < kUplinks; ++m)
    if ((vec >> m) & 1) return m;
  return 0;
}

uint64_t Bit(int m) { return uint64_t(1) << m; }

// Vectors that depend on the start: the bit at it, bits only below it, bits
// only above it, and the start's neighbours.
void AddDirected(int from, std::vector<uint64_t>* vectors) {
  const uint64_t at_or_above = ~uint64_t(0) << from;
  const uint64_t below = ~at_or_above;
  vectors->push_back(Bit(from));
  vectors->push_back(~Bit(from));
  if (below != 0) {
    vectors->push_back(below);
    vectors->push_back(Bit(0));
    vectors->push_back(Bit(from - 1));
    vectors->push_back(Bit(from - 1) | Bit(0));
  }
  if (from + 1 < kUplinks) {
    vectors->push_back(at_or_above & ~Bit(from));
    vectors->push_back(Bit(from + 1));
    vectors->push_back(Bit(from + 1) | (below & 1));
    vectors->push_back(Bit(kUplinks - 1) | below);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vasl_lane_walk>(context.get());

  // ---------------------------------------------------------------- shared vectors
  std::vector<uint64_t> shared = {0, ~uint64_t(0), Bit(kUplinks - 1), 0x5555555555555555ull,
                                  0xaaaaaaaaaaaaaaaaull, 0x00000000ffffffffull,
                                  0xffffffff00000000ull, 0x8000000000000001ull};
  for (int m = 0; m < kUplinks; ++m) {
    shared.push_back(Bit(m));
    shared.push_back(~Bit(m));
    shared.push_back(~uint64_t(0) << m);
    shared.push_back(~(~uint64_t(0) << m));
  }

  std::mt19937_64 rng(kSeed);
  for (int i = 0; i < kRandomVectors; ++i) {
    // sparse, dense and uniform vectors
    uint64_t vec = rng();
    switch (i % 3) {
      case 0: vec &= rng() & rng() & rng(); break;
      case 1: vec |= rng() | rng(); break;
      default: break;
    }
    shared.push_back(vec);
  }

  // ---------------------------------------------------------------- run
  uint64_t checked = 0;
  uint64_t directed = 0;
  uint64_t empty = 0;
  uint64_t wrapped = 0;
  uint64_t errors = 0;

  for (int from = 0; from < kUplinks; ++from) {
    std::vector<uint64_t> vectors = shared;
    const size_t shared_count = vectors.size();
    AddDirected(from, &vectors);
    for (size_t i = 0; i < vectors.size(); ++i) {
      const uint64_t vec = vectors[i];
      dut->walk_from = from;
      dut->walk_vec = vec;
      dut->eval();
      const int expect = ReferenceWalk(vec, from);
      const int got = dut->walk_path;
      if (got != expect) {
        if (errors < 10)
          std::printf("ERROR from %d vec %016llx: path %d, expected %d\n", from,
                      (unsigned long long)vec, got, expect);
        ++errors;
      }
      if (vec == 0) ++empty;
      if (vec != 0 && (vec & (~uint64_t(0) << from)) == 0) ++wrapped;
      if (i >= shared_count) ++directed;
      ++checked;
    }
  }
  dut->final();

  // ---------------------------------------------------------------- summary
  std::printf("checked %llu vectors over all %d starts (%llu directed by start, %llu empty, "
              "%llu wrapped below the start), %llu errors\n",
              (unsigned long long)checked, kUplinks, (unsigned long long)directed,
              (unsigned long long)empty, (unsigned long long)wrapped, (unsigned long long)errors);
  if (errors != 0 || empty == 0 || wrapped == 0) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
