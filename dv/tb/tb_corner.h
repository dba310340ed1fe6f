// ============================================================================
// tb_corner.h : directed corner-case and review-case top-level tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_review_cases(Env& env);
bool test_idle_wrap(Env& env);
bool test_gap_phase(Env& env);
bool test_class_edge(Env& env);
bool test_seed_flush(Env& env);
bool test_shadow_flush(Env& env);
bool test_member_loss(Env& env);
bool test_collision_inherited(Env& env);
bool test_bank_conflict(Env& env);
bool test_cong_cases(Env& env);
bool test_t3(Env& env);

}  // namespace tb
