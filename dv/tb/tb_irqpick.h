// ============================================================================
// tb_irqpick.h : picks after reset and late interrupt clears
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_pick_reset(Env& env);
bool test_irq_clear_late(Env& env);

}  // namespace tb
