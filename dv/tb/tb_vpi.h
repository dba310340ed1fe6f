// ============================================================================
// tb_vpi.h : RAM word access through VPI
// ============================================================================
#pragma once

#include <cstdint>
#include <string>

#include "verilated_vpi.h"

namespace tb {

extern const char* const kTop;

vpiHandle   vpi_lookup(const std::string& name);
std::string flt_ram(int lane, int bank);
// skew window entries and to-leaf pointer words, one row per leaf / 8
std::string skew_window_ram(int bank);
std::string pointer_ram(int bank);
// to-leaf entries, eight tags of one column a word
std::string tol_ram(int bank, int column);

// a word of a RAM wrapper's array, masked to the word's width, or of its
// macro where the wrapper's unit is a layout netlist
bool read_word(const std::string& array, int row, uint64_t& value);
bool write_word(const std::string& array, int row, uint64_t value);

}  // namespace tb
