# ============================================================================
# pick.sby : change bits of the to-leaf table, bounded at 12 cycles
# ============================================================================
# Result: bounded. The bmc task checks every assertion in each of the first
# 12 cycles from reset (smtbmc with boolector); the cover task must reach
# each cover statement within the same depth. Deeper runs were not made to
# finish: the solver time roughly doubles with each added cycle.
#
# Checked, with asl_ctb_tol and asl_fbtx at BANKS = 1, COLS = 2, ROWS = 2
# and TAGS = 16 (leaves 0 and 8 in one bank, 32 entries), the queue depth
# as built, for one entry that the solver chooses freely and holds:
#   a_clear_metric      a pick clear that reaches the macro writes the
#                       metric of the entry's last arrival taken by a queue
#   a_response_carries  the response of that pick has feedback valid, the
#                       entry's tag and that metric
#   a_only_picks_clear  the entry's change bit falls only where a pick
#                       clear wrote it
# with these steps, each asserted in every cycle: a_stored_reference and
# a_head_reference (macro and queue head against the reference),
# a_read_reference, a_stage3_reference and a_stage4_reference (read data
# in flight), a_clear_clean (a clear that writes saw no later arrival) and
# a_clear_row.
#
# Assumptions (environment):
#   - no init clear (ctb_clr_q low), so the clear window is not covered;
#     the pick port's window flag is high in cycle 0 alone, as at the end of
#     the first init's clear, so reads are valid from cycle 1 and the reads
#     before the first clear are left to the bound checker and the unit test;
#   - the macros and pointers start cleared, as an init leaves them, and
#     the other registers without reset start with free values;
#   - at most one arrival a cycle, so merges of arrivals of one cycle are
#     left to the unit test;
#   - no parity faults;
#   - the adaptive-gap inputs are free: SKEW_EN, STAMP_SHIFT and the
#     requests' stamps in every cycle, STAMP_EVERY among 2, 4, 8 and 16, and
#     a skew result of either leaf in any cycle, so stamps and reports take
#     requests out of the pair choice (the pointer words start cleared).
# The bmc task took 12 minutes here with the adaptive-gap inputs free.
# The 64-tag, 8-bank build is not proved, and neither is any cycle past 12.

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 12

[engines]
smtbmc boolector

[script]
read_slang -I . asl_ram_rf.v asl_onehot_mux.v asl_ctb_queue.v asl_ctb_arrival.v asl_ctb_drop.v asl_ctb_tol.v asl_fbtx_pick.v asl_fbtx.v asl_pick_formal.sv --top asl_pick_formal
prep -top asl_pick_formal
memory_map
opt -fast

[files]
rtl/include/asl_defs.vh
dv/formal/asl_tl_formal_params.vh
dv/formal/asl_tl_formal_env.svh
rtl/lib/asl_ram_rf.v
rtl/lib/asl_onehot_mux.v
rtl/units/asl_ctb_queue.v
rtl/units/asl_ctb_arrival.v
rtl/units/asl_ctb_drop.v
rtl/units/asl_ctb_tol.v
rtl/units/asl_fbtx_pick.v
rtl/units/asl_fbtx.v
dv/formal/pick/asl_pick_formal.sv
