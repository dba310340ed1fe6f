# ============================================================================
# wbuf_equiv.sby : write buffer against its earlier revisions and its rule
# ============================================================================
# Tasks prove, prove_any, prove_prev and rule are k-induction proofs at
# depth 4 in steps of the global clock (smtbmc with bitwuzla), with a
# basecase from reset over the same depth, at the parameters of the
# instance in asl_flt (ROW_W = ASL_FLT_ROW_W, DEPTH = 16, PIN_W = 4, pin
# span 13). The clock and every input are free, except that reset is held
# low over the first two clock edges and the assumptions below.
#
# prove and prove_any compare the revised unit with the reference revision
# (no hit flag, no expiry, no replacement). Every output of the reference
# and the valid bits, indices and entries of the two are asserted equal.
# The revised unit has no wb_idx port, and the reference's wb_idx is
# compared against the revised index storage. Assumed: no cycle has a
# hit's write (push_v and push_hit) with an index that no slot holds, a
# full buffer and an expired slot, where the revised unit replaces the
# slot and the reference drops the write. Expired is taken by the revised
# unit's rule (section 5.10): a held slot whose flag from the cycle before
# is set, whose pin count is zero and whose index the lookup of the cycle
# (look_v, look_idx) does not have. Timestamps, gaps, pin counts and
# lookups are otherwise free, so every other push, hit or not, is in the
# proof, and so is a hit's write that the revised unit drops.
#
# prove_prev compares the revised unit with the revision before the pins,
# which has the hit flag, the expiry flags and the replacement. Assumed:
# look_v low and push_pin zero. Asserted: every output, the valid bits,
# indices, entries and expiry flags of the two are equal, and the pin
# counts of the revised unit stay zero. Replacements by a hit's write are
# in this proof, so the pins are the only change of behaviour.
#
# rule checks the revised unit alone with no assumption: a push with a new
# index at a full buffer replaces the lowest expired slot, as defined
# above, when it is a hit's write and is dropped otherwise, and a filled
# slot takes push_pin as its pin count, or 13 when the lookup of the cycle
# has the pushed index. Which lookups feed push_pin and look_v, and that
# the counts then follow the lookups in flight, is proved in
# dv/formal/flt (group w) and not here. The expiry flags themselves
# (age against GAP, no push in the cycle before) are checked by the bound
# assertion a_expiry in simulation only.
#
# Assumption of prove and prove_prev: the index and entry storage, which
# has no reset, powers up with the same contents in both copies. Every
# output, the reference's wb_idx included, and every register is then
# compared in every cycle. prove_any drops the assumption and compares the
# index and entry of an entry, in wb_idx and in the storage, only while
# the entry is valid.
#
# Every task also asserts that no two held slots of the revised unit share
# an index, which the induction steps need.
#
# Negative controls, each on a copy of the revised unit with one
# deliberate change, run as bounded checks and must fail from an
# assertion: neg runs the prove miter with a changed drain pick over 16
# steps, and neg_rule runs the rule with the lookup's select of the lowest
# expired slot inverted over 44 steps, enough to fill all 16 slots after
# reset.
#
# memory_map turns the index and entry arrays into flops. Left as SMT
# arrays, the induction step of either proof was still open after five
# minutes.
#
# The references and the changed copies are written by formal.mk into
# $WBUF_EQUIV_SRC. Multiclock mode keeps the asynchronous reset in the
# model.

[tasks]
prove pos same_ref
prove_any pos any_ref
prove_prev pos prev
rule pos rule_only
neg bmc same_ref
neg_rule bmc_long rule_only

[options]
pos: mode prove
pos: depth 4
bmc: mode bmc
bmc: depth 16
bmc_long: mode bmc
bmc_long: depth 44
multiclock on

[engines]
smtbmc bitwuzla

[script]
same_ref: read_slang -D WBUF_EQUIV_SAME_INIT -I . asl_flt_first.v asl_flt_wbuf.v asl_flt_wbuf_ref.v asl_flt_wbuf_equiv.sv --top asl_flt_wbuf_equiv
any_ref: read_slang -I . asl_flt_first.v asl_flt_wbuf.v asl_flt_wbuf_ref.v asl_flt_wbuf_equiv.sv --top asl_flt_wbuf_equiv
prev: read_slang -D WBUF_EQUIV_PREV -D WBUF_EQUIV_SAME_INIT -I . asl_flt_first.v asl_flt_wbuf.v asl_flt_wbuf_prev.v asl_flt_wbuf_equiv.sv --top asl_flt_wbuf_equiv
rule_only: read_slang -D WBUF_EQUIV_RULE -I . asl_flt_first.v asl_flt_wbuf.v asl_flt_wbuf_equiv.sv --top asl_flt_wbuf_equiv
prep -top asl_flt_wbuf_equiv
memory_map

[files]
asl_defs.vh rtl/include/asl_defs.vh
asl_flt_first.v rtl/units/asl_flt_first.v
pos: asl_flt_wbuf.v rtl/units/asl_flt_wbuf.v
neg: asl_flt_wbuf.v $WBUF_EQUIV_SRC/asl_flt_wbuf_neg.v
neg_rule: asl_flt_wbuf.v $WBUF_EQUIV_SRC/asl_flt_wbuf_neg_rule.v
asl_flt_wbuf_ref.v $WBUF_EQUIV_SRC/asl_flt_wbuf_ref.v
asl_flt_wbuf_prev.v $WBUF_EQUIV_SRC/asl_flt_wbuf_prev.v
asl_flt_wbuf_equiv.sv dv/formal/wbuf_equiv/asl_flt_wbuf_equiv.sv
