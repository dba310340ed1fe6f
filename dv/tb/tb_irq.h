// ============================================================================
// tb_irq.h : per-cycle trace of the interrupt pin
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tb_env.h"
#include "verilated_vpi.h"

namespace tb {

struct IrqPin {
  vpiHandle handle = nullptr;
  std::vector<int8_t> level;

  bool attach(Env& env) {
    std::string name = "TOP.asl_top.irq";
    handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
    if (!handle) env.fail("no VPI access to " + name);
    return handle != nullptr;
  }

  // level held during cycle c, sampled before the cycle's inputs are driven
  void sample(int64_t c) {
    if (!handle || c < 0) return;
    s_vpi_value data;
    data.format = vpiIntVal;
    vpi_get_value(handle, &data);
    if (static_cast<int64_t>(level.size()) <= c) level.resize(static_cast<size_t>(c) + 1, -1);
    level[static_cast<size_t>(c)] = static_cast<int8_t>(data.value.integer & 1);
  }

  int at(int64_t c) const {
    return (c >= 0 && c < static_cast<int64_t>(level.size())) ? level[static_cast<size_t>(c)] : -1;
  }
};

}  // namespace tb
