// ============================================================================
// tb_pick.h : directed tests of the to-leaf table and picks
// ============================================================================
#pragma once

#include <cstdint>

namespace tb {

class Env;

// shim of a good arrival from source leaf over path tag, without a pair
uint32_t tol_arrival_shim(uint16_t leaf, uint8_t tag, uint8_t congestion);

bool test_pick_dr5(Env& env);
bool test_pick_queued(Env& env);
bool test_pick_queue_fill(Env& env);
bool test_pick_four(Env& env);
bool test_pick_init(Env& env);
bool test_pick_refresh(Env& env);

}  // namespace tb
