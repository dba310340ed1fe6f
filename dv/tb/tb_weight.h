// ============================================================================
// tb_weight.h : weighted group tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_weight_ties(Env& env);
bool test_weight_remap(Env& env);
bool test_weight_max(Env& env);
bool test_weight_writes(Env& env);
bool test_weight_commit(Env& env);
bool test_weight_ones(Env& env);

}  // namespace tb
