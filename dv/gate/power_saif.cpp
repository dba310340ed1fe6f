// ============================================================================
// power_saif.cpp : SAIF activity window of the T3 power build
// ============================================================================
#include <cstdint>
#include <memory>

#include "verilated.h"
#include "verilated_saif_c.h"

namespace {

// one clock period of 320 MHz in the trace's 1 ps unit
constexpr uint64_t kPeriodPs = 3125;

std::unique_ptr<VerilatedSaifC> saif;

}  // namespace

// Time restarts at zero for the window, because the SAIF writer measures its
// duration from time zero rather than from the open. The first sample counts
// one toggle on every bit that is high when the window opens. Every sample is
// taken after the cycle's last evaluation, so a register output toggles at
// most once a sample and the clock itself is never seen.
extern "C" bool asl_power_open(const char* path) {
  if (saif) return false;
  Verilated::threadContextp()->traceEverOn(true);
  saif = std::make_unique<VerilatedSaifC>();
  Verilated::threadContextp()->trace(saif.get(), 99);
  saif->open(path);
  if (!saif->isOpen()) return false;
  saif->dump(0);
  return true;
}

extern "C" void asl_power_sample(int64_t cycles) {
  if (saif) saif->dump(static_cast<uint64_t>(cycles) * kPeriodPs);
}

extern "C" bool asl_power_close() {
  if (!saif || !saif->isOpen()) return false;
  saif->close();
  saif.reset();
  return true;
}
