// ============================================================================
// tb_wbuf.h : flowlet write buffer fill and drop tests
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_wbuf_drop(Env& env);
bool test_wbuf_drop_cong(Env& env);

}  // namespace tb
