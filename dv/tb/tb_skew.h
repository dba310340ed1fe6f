// ============================================================================
// tb_skew.h : directed top-level tests of the adaptive gap
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_skew_collide(Env& env);
bool test_skew_windows(Env& env);
bool test_skew_every(Env& env);
bool test_skew_shift(Env& env);
bool test_skew_saturate(Env& env);
bool test_skew_age0(Env& env);
bool test_skew_result_race(Env& env);
bool test_skew_reports(Env& env);
bool test_skew_writes(Env& env);
bool test_skew_fresh(Env& env);
bool test_skew_unpicked(Env& env);
bool test_skew_reset(Env& env);

}  // namespace tb
