// ============================================================================
// tb_fabric.h : leaf-spine fabric model, T2, T2W and T5 tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_t2(Env& env);
bool test_t2_speed400(Env& env);
bool test_t2w(Env& env);
bool test_t5(Env& env);
bool test_t5_gap2(Env& env);
bool test_t5_gap200(Env& env);

}  // namespace tb
