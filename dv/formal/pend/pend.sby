# ============================================================================
# pend.sby : pending bit of the skew results, bounded at DEPTH cycles
# ============================================================================
# Result: bounded. The bmc task checks every assertion in each of the first
# 16 cycles from reset (smtbmc with boolector); the cover task must reach
# each cover statement within the same depth.
#
# Checked, with asl_ctb_tol and asl_fbtx at BANKS = 1, COLS = 2, ROWS = 2
# and TAGS = 16 (leaves 0 and 8 in one bank, so their two pointer words
# share the pointer macro and its result slot):
#   p_pend_only_pick      the pending bit is written 0 only by a pick
#                         pointer write of its row with fbtx_tl_pend_clr,
#                         and no result of the row was written in that
#                         cycle or the three before
#   p_pend_set_by_result  the pending bit is written 1 only with a result
#   p_result_newer        a result write stores the latest result presented
#                         for its leaf, newer than the leaf's last result
#                         write, with the pending bit and even parity
#   p_pend_clr_carried    fbtx_tl_pend_clr in a + 4 only for a group whose
#                         report response in a + 6 carries the result that
#                         its read returned with the pending bit set and good
#                         parity
#   p_report_clears       every report response's group asked for the clear
#   p_fall_unchanged      end to end on the stored words: a pending bit that
#   p_fall_reported       falls was cleared by the pick pointer write of its
#                         row with fbtx_tl_pend_clr, the stored result is the
#                         one that group's read returned, and the group's
#                         report response two cycles later carries it
# The first five are also concurrent SVA in dv/sva/asl_ctb_tol_sva.sv
# (a_pend_only_pick, a_pend_set_by_result, a_result_newer) and
# dv/sva/asl_fbtx_sva.sv (a_pend_clr_carried, a_report_clears); the two
# end-to-end ones in dv/unit/fbtx/asl_fbtx_tb.v (a_fall_unchanged,
# a_fall_reported).
#
# Assumptions (environment):
#   - no init clear, so the slot discard of the clear window is not covered;
#     the pick port's window flag is high in cycle 0 alone, as at the end of
#     the first init's clear, so reads are valid from cycle 1 and the reads
#     before the first clear are left to the bound checker and the unit test;
#   - STAMP_EVERY is 2, 4, 8 or 16 (its register range); SKEW_EN,
#     STAMP_SHIFT, the requests and the results (value, shift, leaf 0 or 8,
#     at most one a cycle as asl_skew presents them) are free in every cycle;
#   - the to-leaf entries start cleared and take no arrivals; the two
#     pointer words start with any value, pending or not, of any parity;
#   - the other registers without reset start with free values.
# The 8-bank build is not proved, and neither is any cycle past 16.

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 16

[engines]
smtbmc boolector

[script]
read_slang -I . asl_ram_rf.v asl_onehot_mux.v asl_ctb_queue.v asl_ctb_arrival.v asl_ctb_drop.v asl_ctb_tol.v asl_fbtx_pick.v asl_fbtx.v asl_pend_formal.sv --top asl_pend_formal
prep -top asl_pend_formal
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
dv/formal/pend/asl_pend_formal.sv
