// ============================================================================
// asl_timebase.h : clock cycles of a timestamp quantum
// ============================================================================
#pragma once

#include <cstdint>

#include "asl_regs.h"

namespace asl {

// cycles of one quantum of 2^q ns at a CLK_PERIOD value (16 fraction bits)
inline double cycles_per_quantum(int q, uint32_t clk_period = ASL_CLK_PERIOD_RESET) {
  return static_cast<double>(1u << q) * 65536.0 / clk_period;
}

}  // namespace asl
