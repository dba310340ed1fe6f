// ============================================================================
// tb_tests.h : top-level test entry points
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_smoke(Env& env);
bool test_random(Env& env);
bool test_burst(Env& env);
bool test_commit_traffic(Env& env);
bool test_t1(Env& env);
bool test_reset(Env& env);
bool test_gap_edge(Env& env);
bool test_wrap(Env& env);
bool test_weight_random(Env& env);
bool test_skew_random(Env& env);
bool test_skew_reduced(Env& env);

}  // namespace tb
