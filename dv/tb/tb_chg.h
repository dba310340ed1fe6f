// ============================================================================
// tb_chg.h : member table reads under group commits
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_chg_words(Env& env);

}  // namespace tb
