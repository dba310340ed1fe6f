// ============================================================================
// tb_review.h : top-level tests of the later design review findings
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_commit_elephant(Env& env);
bool test_scrub_saturate(Env& env);

}  // namespace tb
