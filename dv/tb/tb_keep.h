// ============================================================================
// tb_keep.h : flow paths kept through dropped writes and sweeps
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_keep_drop(Env& env);
bool test_keep_drop_line(Env& env);
bool test_sweep_wrap_pass(Env& env);

}  // namespace tb
