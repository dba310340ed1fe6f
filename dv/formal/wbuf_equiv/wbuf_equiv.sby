# ============================================================================
# wbuf_equiv.sby : write buffer equivalence with its reference revision
# ============================================================================
# Tasks prove and prove_any are k-induction proofs at depth 4 in steps of
# the global clock (smtbmc with bitwuzla), with a basecase from reset over
# the same depth, at the parameters of the instance in asl_flt (ROW_W =
# ASL_FLT_ROW_W, DEPTH = 16). The harness asserts that every output of the
# reference and the valid bits, indices and entries of the two revisions
# are equal. The revised unit has no wb_idx port, and the reference's
# wb_idx is compared against the revised index storage.
#
# Not proved: the revised unit lets a hit's write (push_hit) with an index
# that no slot holds take the lowest expired slot of a full buffer, where
# the reference drops the write (section 5.10). The harness assumes that
# this never happens: no cycle has push_v and push_hit with a new index, a
# full buffer and an expired slot. Every other push, hit or not, and the
# slot expiry flags themselves (with free age_now_q and csr_gap) are in the
# proof, so the two revisions agree on every trace without such a push.
# The expiry rule and the replacement are checked by the bound assertions
# of asl_flt_wbuf_sva in simulation only.
#
# Assumption of prove: the index and entry storage, which has no reset,
# powers up with the same contents in both copies. Every output, the
# reference's wb_idx included, and every register is then compared in
# every cycle. prove_any drops the assumption and compares the index and
# entry of an entry, in wb_idx and in the storage, only while the entry is
# valid.
#
# Task neg runs the prove miter as a bounded check over 16 steps on a copy
# of the revised unit with one deliberate change and must fail.
#
# memory_map turns the index and entry arrays into flops. Left as SMT
# arrays, the induction step of either proof was still open after five
# minutes.
#
# The reference and the changed copy are written by formal.mk into
# $WBUF_EQUIV_SRC. Multiclock mode keeps the asynchronous reset in the model.
# The clock and every input are free, except that reset is held low over
# the first two clock edges.

[tasks]
prove pos same
prove_any pos
neg same

[options]
pos: mode prove
pos: depth 4
neg: mode bmc
neg: depth 16
multiclock on

[engines]
smtbmc bitwuzla

[script]
same: read_slang -D WBUF_EQUIV_SAME_INIT -I . asl_flt_first.v asl_flt_wbuf.v asl_flt_wbuf_ref.v asl_flt_wbuf_equiv.sv --top asl_flt_wbuf_equiv
~same: read_slang -I . asl_flt_first.v asl_flt_wbuf.v asl_flt_wbuf_ref.v asl_flt_wbuf_equiv.sv --top asl_flt_wbuf_equiv
prep -top asl_flt_wbuf_equiv
memory_map

[files]
asl_defs.vh rtl/include/asl_defs.vh
asl_flt_first.v rtl/units/asl_flt_first.v
pos: asl_flt_wbuf.v rtl/units/asl_flt_wbuf.v
neg: asl_flt_wbuf.v $WBUF_EQUIV_SRC/asl_flt_wbuf_neg.v
asl_flt_wbuf_ref.v $WBUF_EQUIV_SRC/asl_flt_wbuf_ref.v
asl_flt_wbuf_equiv.sv dv/formal/wbuf_equiv/asl_flt_wbuf_equiv.sv
