// ============================================================================
// tb_tile.h : cycle of the remote-metric row read
// ============================================================================
#pragma once

namespace tb {

class Env;

bool test_remote_read_cycle(Env& env);

}  // namespace tb
