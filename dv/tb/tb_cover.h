// ============================================================================
// tb_cover.h : coverage-directed top-level tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_cov_regs(Env& env);
bool test_cov_points(Env& env);
bool test_cov_reg_edges(Env& env);

}  // namespace tb
