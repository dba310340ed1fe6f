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
  std::vector<int8_t> model;  // the model's level, where sampled with the environment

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

  // the pin and the model's level of the current cycle
  void sample(Env& env) {
    const int64_t c = env.cycle();
    sample(c);
    if (!handle || c < 0) return;
    if (static_cast<int64_t>(model.size()) <= c) model.resize(static_cast<size_t>(c) + 1, -1);
    model[static_cast<size_t>(c)] = static_cast<int8_t>(env.model().irq_level(c));
  }

  int at(int64_t c) const {
    return (c >= 0 && c < static_cast<int64_t>(level.size())) ? level[static_cast<size_t>(c)] : -1;
  }

  int model_at(int64_t c) const {
    return (c >= 0 && c < static_cast<int64_t>(model.size())) ? model[static_cast<size_t>(c)] : -1;
  }

  // Pin against the model over cycles from to to. A cycle the model did not
  // sample fails, as the comparison would otherwise pass unseen.
  bool compare(Env& env, int64_t from, int64_t to, const std::string& what) const {
    for (int64_t c = from; c <= to; c++) {
      if (at(c) == model_at(c) && model_at(c) >= 0) continue;
      env.fail(what + ": irq " + std::to_string(at(c)) + " in cycle " + std::to_string(c) + ", model " +
               std::to_string(model_at(c)));
      return false;
    }
    return true;
  }
};

}  // namespace tb
