// ============================================================================
// tb_remap.h : remap paths through member changes on an unsettled lane
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_remap_return(Env& env);
bool test_remap_back(Env& env);
bool test_remap_settle(Env& env);
bool test_remap_flap(Env& env);
bool test_remap_weight(Env& env);
bool test_remap_reserve(Env& env);

}  // namespace tb
