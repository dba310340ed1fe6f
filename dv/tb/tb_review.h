// ============================================================================
// tb_review.h : top-level tests of the later design review findings
// ============================================================================
#pragma once

#include <cstdint>
#include <vector>

namespace tb {

class Env;

// Steps shared with the read-cycle test.
std::vector<uint8_t> spread_slots(Env& env, const std::vector<uint8_t>& members);
void wait_window_clear(Env& env);
uint32_t feedback_shim(uint16_t source_leaf, uint8_t tag, uint8_t metric);

bool test_commit_elephant(Env& env);
bool test_scrub_saturate(Env& env);

}  // namespace tb
