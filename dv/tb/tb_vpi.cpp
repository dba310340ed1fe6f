// ============================================================================
// tb_vpi.cpp : RAM word access through VPI
// ============================================================================
#include "tb_vpi.h"

#include <cstdio>

namespace tb {

const char* const kTop = "TOP.asl_top";

vpiHandle vpi_lookup(const std::string& name) {
  return vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
}

std::string flt_ram(int lane, int bank) {
  char name[160];
  snprintf(name, sizeof(name), "%s.g_lane[%d].g_flt.u_flt.g_bank[%d].u_ram.mem_q", kTop, lane, bank);
  return name;
}

std::string skew_window_ram(int bank) {
  char name[160];
  snprintf(name, sizeof(name), "%s.g_cong.u_skew.g_win[%d].u_ram.mem_q", kTop, bank);
  return name;
}

std::string pointer_ram(int bank) {
  char name[160];
  snprintf(name, sizeof(name), "%s.g_cong.u_ctb.u_tol.g_bank[%d].u_ptr_ram.mem_q", kTop, bank);
  return name;
}

namespace {

vpiHandle ram_word(const std::string& array, int row) {
  vpiHandle mem = vpi_lookup(array);
  return mem ? vpi_handle_by_index(mem, row) : nullptr;
}

}  // namespace

bool read_word(const std::string& array, int row, uint64_t& value) {
  vpiHandle word = ram_word(array, row);
  if (!word) return false;
  s_vpi_value data;
  data.format = vpiVectorVal;
  vpi_get_value(word, &data);
  int width = vpi_get(vpiSize, word);
  value     = data.value.vector[0].aval;
  if (width > 32) value |= static_cast<uint64_t>(data.value.vector[1].aval) << 32;
  if (width < 64) value &= (1ull << width) - 1;
  return true;
}

bool write_word(const std::string& array, int row, uint64_t value) {
  vpiHandle word = ram_word(array, row);
  if (!word) return false;
  s_vpi_vecval vec[2];
  vec[0].aval = static_cast<uint32_t>(value);
  vec[0].bval = 0;
  vec[1].aval = static_cast<uint32_t>(value >> 32);
  vec[1].bval = 0;
  s_vpi_value data;
  data.format       = vpiVectorVal;
  data.value.vector = vec;
  vpi_put_value(word, &data, nullptr, vpiNoDelay);
  return true;
}

}  // namespace tb
