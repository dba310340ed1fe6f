// ============================================================================
// tb_errors.h : injected storage errors and interrupt tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_flt_parity(Env& env);
bool test_ctb_parity(Env& env);
bool test_tol_parity(Env& env);
bool test_irq(Env& env);

}  // namespace tb
