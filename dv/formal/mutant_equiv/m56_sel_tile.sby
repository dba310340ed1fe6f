# ============================================================================
# m56_sel_tile.sby : M56 found reset fault, equivalence proof
# ============================================================================
# Result: unbounded for task prove, a k-induction proof at depth 4 in steps
# of the global clock (smtbmc with bitwuzla), with a basecase from reset over
# the same depth. Two copies of asl_sel_tile, the RTL and the M56 copy, take
# the same free inputs. sel_vld_s14, sel_lane_s14 and sel_path_s14 are
# asserted equal in every step, and sel_found_s14 in every step with
# sel_vld_s14 high, which is the only case asl_sel reads it in. Every other
# register with a reset, the tie table and the clock-gate latches (from the
# third step on) are asserted equal as well. The s11 and s12 registers have
# no reset and load through clock gates, so they are asserted equal once a
# load has taken place after the start, and sel_vld_s11 and sel_vld_s12 are
# asserted to imply that load.
#
# Multiclock mode keeps the clock-gate latches and the asynchronous reset in
# the model. The clock and every input are free, except that reset is held
# low over the first two clock edges.
#
# Task neg_guard drops the sel_vld_s14 guard from a_found and runs as a
# bounded check over 6 steps. It must fail.
#
# The M56 copy is written by formal.mk into $MUTANT_EQUIV_SRC with
# mutate.py apply and renamed asl_sel_tile_mut.

[tasks]
prove
neg_guard

[options]
prove: mode prove
prove: depth 4
neg_guard: mode bmc
neg_guard: depth 6
multiclock on

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . asl_cg.v asl_sel_many.v asl_sel_first.v asl_sel_tie.v asl_sel_tile.v asl_sel_tile_mut.v asl_mutant_sel_tile.sv --top asl_mutant_sel_tile
neg_guard: read_slang -D MUTANT_EQUIV_NO_GUARD -I . asl_cg.v asl_sel_many.v asl_sel_first.v asl_sel_tie.v asl_sel_tile.v asl_sel_tile_mut.v asl_mutant_sel_tile.sv --top asl_mutant_sel_tile
prep -top asl_mutant_sel_tile

[files]
asl_defs.vh rtl/include/asl_defs.vh
asl_cg.v rtl/lib/asl_cg.v
asl_sel_many.v rtl/units/asl_sel_many.v
asl_sel_first.v rtl/units/asl_sel_first.v
asl_sel_tie.v rtl/units/asl_sel_tie.v
asl_sel_tile.v rtl/units/asl_sel_tile.v
asl_sel_tile_mut.v $MUTANT_EQUIV_SRC/asl_sel_tile_mut.v
asl_mutant_sel_tile.sv dv/formal/mutant_equiv/asl_mutant_sel_tile.sv
