// ============================================================================
// tb_fabric.h : leaf-spine fabric model and T2 balance test
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_t2(Env& env);
bool test_t2_speed400(Env& env);
bool test_t2w(Env& env);

}  // namespace tb
