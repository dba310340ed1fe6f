// ============================================================================
// tb_sweep.h : flowlet sweeper clears and pass overruns
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_sweep(Env& env);
bool test_sweep_restart(Env& env);
bool test_sweep_parity(Env& env);
bool test_sweep_gap(Env& env);

}  // namespace tb
