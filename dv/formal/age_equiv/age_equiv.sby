# ============================================================================
# age_equiv.sby : timebase unit equivalence with its reference revision
# ============================================================================
# Tasks prove and prove_any are k-induction proofs at depth 4 in steps of
# the global clock (smtbmc with bitwuzla), with a basecase from reset over
# the same depth. The harness asserts that every output of the two
# revisions is equal in every cycle, and holds the induction with the state
# relation: the revised window tick count is the reference count plus one,
# the reference count is below 65535, and every other register is equal.
#
# Assumption of both: csr_skew_window is not 0 in any step. SKEW_WINDOW
# holds 1 to 65535 and refuses a write of 0. In the builds without
# congestion asl_csr drives csr_skew_window at 0, the revisions then differ
# on age_win_step and age_win_num, and asl_top leaves both unloaded.
#
# Assumption of prove: the decision stamp delay line, which has no reset,
# powers up with the same contents in both copies, so age_dec_stamp and
# every stage are compared in every cycle. prove_any drops the assumption
# and compares stage k from the k-th clock edge on and age_dec_stamp from
# edge 16. Every other output is compared in every cycle in both tasks.
#
# Task neg runs the output comparison alone, with the prove assumptions, as
# a bounded check over 24 steps on a copy of the revised unit with one
# deliberate change and must fail.
#
# The reference and the changed copy are written by formal.mk into
# $AGE_EQUIV_SRC. Multiclock mode keeps the asynchronous reset in the
# model. The clock and every input are free, except that reset is held low
# over the first two clock edges.

[tasks]
prove pos same
prove_any pos
neg same

[options]
pos: mode prove
pos: depth 4
neg: mode bmc
neg: depth 24
multiclock on

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D AGE_EQUIV_SAME_INIT -I . asl_age.v asl_age_ref.v asl_age_equiv.sv --top asl_age_equiv
prove_any: read_slang -I . asl_age.v asl_age_ref.v asl_age_equiv.sv --top asl_age_equiv
neg: read_slang -D AGE_EQUIV_SAME_INIT -D AGE_EQUIV_OUTPUTS_ONLY -I . asl_age.v asl_age_ref.v asl_age_equiv.sv --top asl_age_equiv
prep -top asl_age_equiv
memory_map

[files]
asl_defs.vh rtl/include/asl_defs.vh
pos: asl_age.v rtl/units/asl_age.v
neg: asl_age.v $AGE_EQUIV_SRC/asl_age_neg.v
asl_age_ref.v $AGE_EQUIV_SRC/asl_age_ref.v
asl_age_equiv.sv dv/formal/age_equiv/asl_age_equiv.sv
