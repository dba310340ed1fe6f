// ============================================================================
// tb_chg_kth.cpp : k-th live select against a reference
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vasl_chg_kth.h"
#include "verilated.h"

namespace {

constexpr int kPaths = 64;
constexpr int kRandomVectors = 2000000;

struct Vector {
  uint64_t live;
  uint32_t rank;
};

// Index of the set bit of live with rank set bits below it, or -1.
int KthSetBit(uint64_t live, uint32_t rank) {
  uint32_t seen = 0;
  for (int bit = 0; bit < kPaths; ++bit) {
    if ((live >> bit) & 1) {
      if (seen == rank) return bit;
      ++seen;
    }
  }
  return -1;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vasl_chg_kth>(context.get());
  std::mt19937_64 rng(0x6b7468u);

  // ---------------------------------------------------------------- corner vectors
  std::vector<Vector> vectors;
  for (uint32_t rank = 0; rank < kPaths; ++rank) {
    vectors.push_back({0, rank});
    vectors.push_back({~0ull, rank});
  }
  for (int bit = 0; bit < kPaths; ++bit) {
    for (uint32_t rank = 0; rank < 2; ++rank) vectors.push_back({1ull << bit, rank});
    vectors.push_back({~0ull ^ (1ull << bit), 62});
    vectors.push_back({~0ull ^ (1ull << bit), 63});
  }
  for (int block = 0; block < 8; ++block) {
    for (uint32_t rank = 0; rank < 10; ++rank) {
      vectors.push_back({0xffull << (8 * block), rank});
      vectors.push_back({0x81ull << (8 * block), rank});
    }
  }

  // ---------------------------------------------------------------- random vectors
  // Densities from a single bit to all ones, ranks mostly below the count and
  // some at or above it, where nothing may be found.
  for (int i = 0; i < kRandomVectors; ++i) {
    uint64_t live = rng();
    switch (rng() % 5) {
      case 0: live &= rng() & rng(); break;
      case 1: live &= rng() & rng() & rng() & rng(); break;
      case 2: live |= rng() | rng(); break;
      case 3: live = 1ull << (rng() % kPaths) | 1ull << (rng() % kPaths); break;
      default: break;
    }
    const uint32_t count = __builtin_popcountll(live);
    uint32_t rank;
    if (count != 0 && rng() % 8 != 0) rank = uint32_t(rng() % count);
    else rank = uint32_t(rng() % kPaths);
    vectors.push_back({live, rank});
  }

  // ---------------------------------------------------------------- run
  uint64_t errors = 0;
  uint64_t found = 0;
  dut->clk = 0;
  dut->eval();
  for (size_t i = 0; i < vectors.size(); ++i) {
    dut->chg_live_s13 = vectors[i].live;
    dut->chg_rank_s13 = vectors[i].rank;
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();

    const int want = KthSetBit(vectors[i].live, vectors[i].rank);
    const bool got_found = dut->chg_found_s14;
    const bool bad = want < 0 ? got_found : (!got_found || dut->chg_path_s14 != uint32_t(want));
    if (bad) {
      if (errors < 10)
        std::printf("ERROR live %016llx rank %u: found %d path %u, expected %d\n",
                    (unsigned long long)vectors[i].live, vectors[i].rank, int(got_found),
                    unsigned(dut->chg_path_s14), want);
      ++errors;
    }
    if (want >= 0) ++found;
  }

  dut->final();
  std::printf("checked %zu vectors (%llu with a set bit of that rank), %llu errors\n",
              vectors.size(), (unsigned long long)found, (unsigned long long)errors);
  if (errors != 0) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
