// ============================================================================
// tb_vpi.cpp : RAM word access through VPI
// ============================================================================
#include "tb_vpi.h"

#include <cstdio>
#include <map>
#include <vector>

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

std::string tol_ram(int bank, int column) {
  char name[160];
  snprintf(name, sizeof(name), "%s.g_cong.u_ctb.u_tol.g_bank[%d].g_col[%d].u_ram.mem_q", kTop, bank, column);
  return name;
}

namespace {

// ---------------------------------------------------------------- netlist names
// A unit's layout netlist is flat, so the macro of each RAM wrapper in it is
// one escaped instance of the unit, for example
// \g_win[6].u_ram/g_128x64.u_macro with its array mem. Instance levels below
// the unit are joined by '/' and generate blocks by '.'. Verilator keeps the
// backslash and the closing space of an escaped name in its scope name.
const char* const kMacroBlocks[] = {"g_128x64", "g_2048x39", "g_256x256"};
const char* const kWrapperArray  = ".mem_q";

bool is_instance(const std::string& level) { return level.compare(0, 2, "u_") == 0; }

std::vector<std::string> split_levels(const std::string& path) {
  std::vector<std::string> levels;
  size_t start = 0;
  while (start <= path.size()) {
    size_t dot = path.find('.', start);
    if (dot == std::string::npos) dot = path.size();
    levels.push_back(path.substr(start, dot - start));
    start = dot + 1;
  }
  return levels;
}

// The deepest unit instance on the path is tried first.
vpiHandle netlist_array(const std::string& array) {
  const std::string top    = std::string(kTop) + ".";
  const std::string suffix = kWrapperArray;
  if (array.size() <= top.size() + suffix.size() || array.compare(0, top.size(), top) != 0 ||
      array.compare(array.size() - suffix.size(), suffix.size(), suffix) != 0)
    return nullptr;
  const std::vector<std::string> levels =
      split_levels(array.substr(top.size(), array.size() - top.size() - suffix.size()));

  for (size_t unit = levels.size() - 1; unit-- > 0;) {
    if (!is_instance(levels[unit])) continue;
    std::string scope = kTop;
    for (size_t i = 0; i <= unit; i++) scope += "." + levels[i];
    std::string inner;
    for (size_t i = unit + 1; i < levels.size(); i++) inner += levels[i] + (is_instance(levels[i]) ? "/" : ".");

    for (const char* block : kMacroBlocks) {
      const std::string name = scope + ".\\" + inner + block + ".u_macro .mem";
      if (vpiHandle mem = vpi_lookup(name)) {
        printf("vpi: %s reached as %s\n", array.c_str(), name.c_str());
        return mem;
      }
    }
  }
  return nullptr;
}

// ---------------------------------------------------------------- array handles
// Handles found are kept for the run, because the hierarchy does not change.
vpiHandle ram_array(const std::string& array) {
  static std::map<std::string, vpiHandle> arrays;
  auto found = arrays.find(array);
  if (found != arrays.end()) return found->second;

  vpiHandle mem = vpi_lookup(array);
  if (!mem) mem = netlist_array(array);
  if (mem) arrays[array] = mem;
  return mem;
}

vpiHandle ram_word(const std::string& array, int row) {
  vpiHandle mem = ram_array(array);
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
  vpi_release_handle(word);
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
  vpi_release_handle(word);
  return true;
}

}  // namespace tb
