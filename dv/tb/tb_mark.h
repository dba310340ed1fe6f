// ============================================================================
// tb_mark.h : drop mark ages, class rule and dropped remap installs
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_mark_idle(Env& env);
bool test_mark_wrap(Env& env);
bool test_gap_rule(Env& env);
bool test_remap_drop(Env& env);
bool test_mark_refresh(Env& env);
bool test_mark_stale(Env& env);

}  // namespace tb
