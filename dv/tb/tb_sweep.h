// ============================================================================
// tb_sweep.h : flowlet sweeper clears and pass overruns
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_sweep(Env& env);

}  // namespace tb
