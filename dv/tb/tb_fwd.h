// ============================================================================
// tb_fwd.h : back-to-back packets of one flow in one lane
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_fwd_spacing(Env& env);

}  // namespace tb
