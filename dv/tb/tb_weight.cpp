// ============================================================================
// tb_weight.cpp : weighted group tests
// ============================================================================
#include <cstdio>

#include "tb_env.h"
#include "tb_weight.h"

namespace tb {

static bool not_written(const char* name) {
  printf("TEST FAIL %s has no body yet\n", name);
  return false;
}

bool test_weight_ties(Env&) { return not_written("weight_ties"); }
bool test_weight_remap(Env&) { return not_written("weight_remap"); }
bool test_weight_max(Env&) { return not_written("weight_max"); }
bool test_weight_writes(Env&) { return not_written("weight_writes"); }
bool test_weight_commit(Env&) { return not_written("weight_commit"); }
bool test_weight_ones(Env&) { return not_written("weight_ones"); }

}  // namespace tb
