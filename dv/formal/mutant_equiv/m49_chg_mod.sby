# ============================================================================
# m49_chg_mod.sby : M49 reciprocal table fault, equivalence lemmas
# ============================================================================
# Result: unbounded for task prove, a k-induction proof at depth 5 in clock
# cycles (smtbmc with bitwuzla), with a basecase over the same depth. Two
# copies of asl_chg_mod at 64 paths, the RTL and the M49 copy, share the
# dividend and the weight total from one asl_chg_wsum, whose live and weight
# inputs are free in every cycle. From the first clock edge on:
#   a_total      the total is at most ASL_WSUM_MAX (960)
#   a_table      for a nonzero total both reciprocal tables give one value
# and from the fourth edge on:
#   a_gold_zero  chg_part_s14 is 0 in the RTL copy when the total of that
#                sample was 0
#   a_mut_zero   the same in the M49 copy
# Before the fourth edge chg_part_s14 holds power-up contents of unreset
# registers, which asl_chg_lane never uses because its reset chg_ok_pipe
# takes four edges to fill.
#
# The step from these lemmas to equal chg_part_s14 is not part of the run.
# It rests on the two copies differing only in the table line, with the
# rest a pipeline without feedback. A direct comparison of chg_part_s14 did
# not finish within 10 minutes, because the solver cannot match the two
# quotient multipliers when their inputs are equal only under a condition.
#
# The fault leaves entry 0 as an integer division by zero, which is
# undefined, so setundef turns every undefined bit into a free input.
#
# Negative controls, each a bounded run over 4 cycles that must fail:
#   neg_total    both copies take a free 10-bit total in place of the
#                asl_chg_wsum output, so totals above 960 are reachable
#   neg_guard    a_table without its nonzero guard
#
# The M49 copy is written by formal.mk into $MUTANT_EQUIV_SRC with
# mutate.py apply and renamed asl_chg_mod_mut.

[tasks]
prove
neg_total
neg_guard

[options]
prove: mode prove
prove: depth 5
neg_total: mode bmc
neg_total: depth 4
neg_guard: mode bmc
neg_guard: depth 4

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . asl_chg_wsum.v asl_chg_mod.v asl_chg_mod_mut.v asl_mutant_chg_mod.sv --top asl_mutant_chg_mod
neg_total: read_slang -D MUTANT_EQUIV_FREE_SUM -I . asl_chg_wsum.v asl_chg_mod.v asl_chg_mod_mut.v asl_mutant_chg_mod.sv --top asl_mutant_chg_mod
neg_guard: read_slang -D MUTANT_EQUIV_NO_GUARD -I . asl_chg_wsum.v asl_chg_mod.v asl_chg_mod_mut.v asl_mutant_chg_mod.sv --top asl_mutant_chg_mod
prep -top asl_mutant_chg_mod
setundef -anyseq

[files]
asl_defs.vh rtl/include/asl_defs.vh
asl_chg_wsum.v rtl/units/asl_chg_wsum.v
asl_chg_mod.v rtl/units/asl_chg_mod.v
asl_chg_mod_mut.v $MUTANT_EQUIV_SRC/asl_chg_mod_mut.v
asl_mutant_chg_mod.sv dv/formal/mutant_equiv/asl_mutant_chg_mod.sv
