# ============================================================================
# csr_equiv.sby : register unit equivalence with its reference revision
# ============================================================================
# Result: unbounded for cong and nocong, a k-induction proof at depth 4 in
# steps of the global clock (smtbmc with bitwuzla), with a basecase from
# reset over the same depth, at ASL_CONG = 1 and 0. The miter compares every
# output in every cycle, except csr_win_wdata and csr_win_strb, which are
# compared while csr_win_req is high. asl_chg samples them only in its
# capture state, inside the request, but asl_chg is not part of this proof.
# The harness also asserts that every register the two revisions share is
# equal, and the invariants that make the removed registers redundant.
#
# Assumption: PADDR is none of the eight WEIGHT addresses (0x0C0 to 0x0DC,
# aligned) in any cycle with PSEL high. The reference revision has no WEIGHT
# registers and refuses those addresses, so the proof says nothing about a
# WEIGHT transfer, the WEIGHT register contents after one, or csr_weight_wr
# for one. Under the assumption the harness asserts that csr_weight holds
# its reset value and csr_weight_wr stays low.
#
# Assumption: the adaptive gap registers are left out in the same way. PADDR
# is none of STAMP_SHIFT to SKEW_INFO (0x200 to 0x220) and PATH_CLASS0..7
# (0x240 to 0x25C), aligned, in any cycle with PSEL high, no CTRL write with
# PSTRB[0] set has SKEW_EN or ADAPT_EN set, and the event inputs of the nine
# counters at 0x18C to 0x1AC are low in every cycle. The reference has none
# of these, so the proof says nothing about a transfer to them, the two CTRL
# bits, those counters, interrupt bits 11 to 13 or SKEW_INFO. Under the
# assumption the harness asserts that the new outputs keep their reset
# values (0 without congestion), csr_shift_change and csr_info_rd stay low,
# and the nine counters stay at 0.
#
# Tasks neg_thr and neg_win run the same miter as a bounded check over 16
# steps on a copy with one deliberate change. Each must fail.
#
# The reference and the changed copies are written by formal.mk into
# $CSR_EQUIV_SRC. Multiclock mode keeps the clock-gate latch and the
# asynchronous reset in the model. The clock and every input are free, except
# that reset is held low over the first two clock edges.

[tasks]
cong pos
nocong pos
neg_thr neg
neg_win neg

[options]
pos: mode prove
pos: depth 4
neg: mode bmc
neg: depth 16
multiclock on

[engines]
smtbmc bitwuzla

[script]
~nocong: read_slang -D CSR_EQUIV_CONG=1 -I . asl_cg.v asl_csr_cnt.v asl_csr_stat.v asl_csr_skew.v asl_csr.v asl_csr_cnt_ref.v asl_csr_stat_ref.v asl_csr_ref.v asl_csr_equiv.sv --top asl_csr_equiv
nocong: read_slang -D CSR_EQUIV_CONG=0 -I . asl_cg.v asl_csr_cnt.v asl_csr_stat.v asl_csr_skew.v asl_csr.v asl_csr_cnt_ref.v asl_csr_stat_ref.v asl_csr_ref.v asl_csr_equiv.sv --top asl_csr_equiv
prep -top asl_csr_equiv

[files]
asl_defs.vh rtl/include/asl_defs.vh
asl_regs.vh rtl/include/asl_regs.vh
asl_cg.v rtl/lib/asl_cg.v
asl_csr_cnt.v rtl/units/asl_csr_cnt.v
asl_csr_stat.v rtl/units/asl_csr_stat.v
asl_csr_skew.v rtl/units/asl_csr_skew.v
pos: asl_csr.v rtl/units/asl_csr.v
neg_thr: asl_csr.v $CSR_EQUIV_SRC/asl_csr_neg_thr.v
neg_win: asl_csr.v $CSR_EQUIV_SRC/asl_csr_neg_win.v
asl_csr_cnt_ref.v $CSR_EQUIV_SRC/asl_csr_cnt_ref.v
asl_csr_stat_ref.v $CSR_EQUIV_SRC/asl_csr_stat_ref.v
asl_csr_ref.v $CSR_EQUIV_SRC/asl_csr_ref.v
asl_csr_equiv.sv dv/formal/csr_equiv/asl_csr_equiv.sv
