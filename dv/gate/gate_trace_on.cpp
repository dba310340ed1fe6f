// ============================================================================
// gate_trace_on.cpp : trace control for the power build's dump module
// ============================================================================

#include "verilated.h"

// The testbench owns the context and neither enables tracing nor advances
// time, and the trace drops every dump at an unchanged time. The dump module
// enables tracing at time zero and moves time on by half a clock period at
// each clock edge, so that every edge is dumped.
extern "C" void asl_gate_trace_on() { Verilated::threadContextp()->traceEverOn(true); }

extern "C" void asl_gate_time_step(int step) { Verilated::threadContextp()->timeInc(step); }
