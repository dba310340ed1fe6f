# ============================================================================
# m59_csr.sby : M59 read error clear fault, equivalence proof
# ============================================================================
# Result: unbounded for task prove, a k-induction proof at depth 4 in steps
# of the global clock (smtbmc with bitwuzla), with a basecase from reset over
# the same depth. Two copies of asl_csr with their own asl_csr_stat and
# counters, the RTL and the M59 copy, take the same free inputs at the
# default parameters (ASL_CONG = 1, ASL_FLOWLET = 1). Every output is
# asserted equal in every step, WEIGHT and adaptive gap transfers and events
# included. M59 changes the clear of csr_read_err_q when a read completes
# (the csr_read_q branch of the transfer control), not its reset value. The
# flag is asserted equal in every step with csr_read_q or csr_info_q high,
# since a SKEW_INFO read carries it through its extra wait, and every other
# register of the two copies, counters included, is asserted equal in every
# step, the clock-gate latch from the third step on. The harness also asserts
# that csr_info_q is set only inside an open read before its data.
#
# Multiclock mode keeps the clock-gate latch and the asynchronous reset in
# the model. The clock and every input are free, except that reset is held
# low over the first two clock edges.
#
# Task neg_guard drops the csr_read_q guard from a_read_err and runs as a
# bounded check over 16 steps. It must fail.
#
# The M59 copy is written by formal.mk into $MUTANT_EQUIV_SRC with
# mutate.py apply and renamed asl_csr_mut.

[tasks]
prove
neg_guard

[options]
prove: mode prove
prove: depth 4
neg_guard: mode bmc
neg_guard: depth 16
multiclock on

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . asl_cg.v asl_csr_cnt.v asl_csr_stat.v asl_csr_skew.v asl_csr.v asl_csr_mut.v asl_mutant_csr.sv --top asl_mutant_csr
neg_guard: read_slang -D MUTANT_EQUIV_NO_GUARD -I . asl_cg.v asl_csr_cnt.v asl_csr_stat.v asl_csr_skew.v asl_csr.v asl_csr_mut.v asl_mutant_csr.sv --top asl_mutant_csr
prep -top asl_mutant_csr

[files]
asl_defs.vh rtl/include/asl_defs.vh
asl_regs.vh rtl/include/asl_regs.vh
asl_cg.v rtl/lib/asl_cg.v
asl_csr_cnt.v rtl/units/asl_csr_cnt.v
asl_csr_stat.v rtl/units/asl_csr_stat.v
asl_csr_skew.v rtl/units/asl_csr_skew.v
asl_csr.v rtl/units/asl_csr.v
asl_csr_mut.v $MUTANT_EQUIV_SRC/asl_csr_mut.v
asl_mutant_csr.sv dv/formal/mutant_equiv/asl_mutant_csr.sv
