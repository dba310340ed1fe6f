// ============================================================================
// tb_chg_mod.cpp : exhaustive test of the remap modulo
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vasl_chg_mod.h"
#include "verilated.h"

namespace {

constexpr int kPaths = 64;
constexpr int kLatency = 2;
constexpr uint32_t kDividends = 1u << 16;

struct Vector {
  uint32_t dividend;
  uint32_t count;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vasl_chg_mod>(context.get());

  // ---------------------------------------------------------------- stimulus
  // Every dividend for every count, one vector a cycle. The count changes
  // fastest so that each cycle also exercises a new table entry.
  const uint64_t total = uint64_t(kDividends) * kPaths;
  Vector pipe[kLatency + 1] = {};
  uint64_t checked = 0;
  uint64_t errors = 0;

  dut->clk = 0;
  dut->eval();
  for (uint64_t cycle = 0; cycle < total + kLatency; ++cycle) {
    Vector in{};
    if (cycle < total) {
      in.dividend = uint32_t(cycle / kPaths);
      in.count = uint32_t(cycle % kPaths) + 1;
    }
    dut->chg_div_s11 = in.dividend;
    dut->chg_count_s11 = in.count;

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();

    for (int i = kLatency; i > 0; --i) pipe[i] = pipe[i - 1];
    pipe[0] = in;

    // ---------------------------------------------------------------- check
    if (cycle + 1 >= kLatency && cycle + 1 - kLatency < total) {
      const Vector& v = pipe[kLatency - 1];
      const uint32_t want = v.dividend % v.count;
      if (dut->chg_rank_s13 != want) {
        if (errors < 10)
          std::printf("ERROR dividend %u count %u: rank %u, expected %u\n", v.dividend, v.count,
                      unsigned(dut->chg_rank_s13), want);
        ++errors;
      }
      ++checked;
    }
  }

  dut->final();
  std::printf("checked %llu vectors, %llu errors\n", (unsigned long long)checked,
              (unsigned long long)errors);
  if (errors != 0 || checked != total) {
    std::printf("TEST FAIL\n");
    return 1;
  }
  std::printf("TEST PASS\n");
  return 0;
}
