# ============================================================================
# gap_equiv.sby : adaptive gap unit equivalence with its reference revision
# ============================================================================
# Task prove is a k-induction proof at depth 4 in steps of the global clock
# (smtbmc with bitwuzla), with a basecase from reset over the same depth.
# The harness asserts that every output of the two revisions is equal in
# every cycle, and holds the induction with the state relation: after a
# cycle with a clear the reference queue, age counters and drop register
# are empty, and otherwise the two copies hold the same queue, counters and
# drops. The tables, their read data and the read stages are equal in every
# cycle.
#
# Sizes: ASL_LEAF_W = 5 (32 leaves, four table rows) and ASL_CTB_ROW_W = 2
# in place of 10 and 7, with every other value of asl_defs.vh as in the
# block (four lanes, a queue of four, eight table columns, three age bits).
# The leaf count sets only the number of counters and table rows, which the
# logic treats alike, and the select widths.
#
# Assumption: the tables, their read data and the read stages, which have
# no reset, power up with the same contents in both copies.
#
# Tasks neg_mask and neg_queue run the output comparison alone as bounded
# checks over 16 steps, each on a copy of the revised unit with one
# deliberate change, and each must fail. neg_mask drops the freshness mask
# of the lane reads in the cycle after a clear, and neg_queue lets the queue
# count through in that cycle.
#
# The reference, the reduced definitions and the changed copies are written
# by formal.mk into $GAP_EQUIV_SRC. Multiclock mode keeps the asynchronous
# reset in the model. The clock and every input are free, except that reset
# is held low over the first two clock edges.

[tasks]
prove pos
neg_mask neg
neg_queue neg

[options]
pos: mode prove
pos: depth 4
neg: mode bmc
neg: depth 16
multiclock on

[engines]
smtbmc bitwuzla

[script]
pos: read_slang -I . asl_ram_rf.v asl_gap_clamp.v asl_gap_age.v asl_gap_read.v asl_gap_info.v asl_gap_queue.v asl_gap.v asl_ref.v asl_gap_equiv.sv --top asl_gap_equiv
neg: read_slang -D GAP_EQUIV_OUTPUTS_ONLY -I . asl_ram_rf.v asl_gap_clamp.v asl_gap_age.v asl_gap_read.v asl_gap_info.v asl_gap_queue.v asl_gap.v asl_ref.v asl_gap_equiv.sv --top asl_gap_equiv
prep -top asl_gap_equiv
memory_map

[files]
asl_defs.vh $GAP_EQUIV_SRC/asl_defs.vh
asl_ram_rf.v rtl/lib/asl_ram_rf.v
asl_gap_clamp.v rtl/units/asl_gap_clamp.v
asl_gap_age.v rtl/units/asl_gap_age.v
asl_gap_info.v rtl/units/asl_gap_info.v
asl_gap.v rtl/units/asl_gap.v
~neg_mask: asl_gap_read.v rtl/units/asl_gap_read.v
neg_mask: asl_gap_read.v $GAP_EQUIV_SRC/asl_gap_read_neg.v
~neg_queue: asl_gap_queue.v rtl/units/asl_gap_queue.v
neg_queue: asl_gap_queue.v $GAP_EQUIV_SRC/asl_gap_queue_neg.v
asl_ref.v $GAP_EQUIV_SRC/asl_ref.v
asl_gap_equiv.sv dv/formal/gap_equiv/asl_gap_equiv.sv
