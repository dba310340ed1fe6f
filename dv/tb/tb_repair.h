// ============================================================================
// tb_repair.h : paths kept through reserve levels, runs and held slots
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_remap_level(Env& env);
bool test_run_long(Env& env);
bool test_run_alias(Env& env);
bool test_wbuf_pin(Env& env);

}  // namespace tb
