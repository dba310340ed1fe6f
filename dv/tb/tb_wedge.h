// ============================================================================
// tb_wedge.h : weighted group edge-case tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_wedge_commit(Env& env);
bool test_wedge_flows(Env& env);
bool test_wedge_tie_writes(Env& env);
bool test_wedge_tie_state(Env& env);
bool test_wedge_lanes(Env& env);
bool test_wedge_cong(Env& env);

}  // namespace tb
