// ============================================================================
// tb_fabric.h : leaf-spine fabric model, T2 and T2W balance tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_t2(Env& env);
bool test_t2_speed400(Env& env);
bool test_t2w(Env& env);

}  // namespace tb
