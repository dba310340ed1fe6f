// ============================================================================
// tb_incast.h : incast and line-rate top-level tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_incast(Env& env);
bool test_incast_pair(Env& env);
bool test_incast_age1(Env& env);
bool test_incast_scrub_edge(Env& env);
bool test_commit_line_rate(Env& env);

}  // namespace tb
