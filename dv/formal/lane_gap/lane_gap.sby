# ============================================================================
# lane_gap.sby : lane classes with two gaps, k-induction
# ============================================================================
# Result: unbounded for tasks prove (ASL_CONG = 1) and prove_nocong
# (ASL_CONG = 0). Each is a k-induction proof at depth 20 (smtbmc with
# bitwuzla), with a basecase from reset over the same depth. asl_lane, with
# its delay lines and run tests (asl_lane_run), is the design, with
# ASL_FLOWLET = 1. The harness stands in for the store and the other units
# and keeps its own model of the entries and of every descriptor in flight.
#
# Checked in every cycle after reset, against the model:
#   - the class of section 5.3 in the decision's events. For the descriptor
#     of cycle t with timestamp T, tag and entry E, a = (T - E.ts) mod 4096,
#     the class is hit when E.valid, the tags match, a <= G, E.path is a
#     member and S[E.path] is set; collision when E.valid, the tags differ
#     and a <= GAP, or when the tags match, a <= G and E.path is not a
#     member; start otherwise. GAP is the value of cycle t, and G that of
#     section 12.6 from the adaptive inputs of t+3 (gap_use_s3 and
#     gap_value_s3, which asl_gap forms from the values of t+1), that is
#     the adaptive value when it is in use and below GAP, and GAP otherwise.
#     In the build without congestion G is GAP;
#   - the fallback of section 5.11: a start whose descriptor is not covered
#     or is marked is classed again against the same E, with r the run age
#     that comes with the run flag (flt_run_age_s8). Fallback hit when the
#     tags match, E.path is a member, S[E.path] is set and the run flag is
#     set with r <= G; fallback collision when the tags differ and either
#     E.valid with a <= GAP or the run flag is set with r <= GAP; start with
#     the hash path otherwise. The run tests look at neither E.ts nor
#     E.valid;
#   - the other event bits, the decision of section 7 and the write of
#     section 5.4 (lane_wr_v_s16 and the whole entry), where a hit, fallback
#     hits included, writes ts = T and valid = 1 whenever E.ts differs from
#     T (a >= 1) or E.valid is clear, a collision write keeps E.valid, and
#     lane_wr_hit_s16 is set exactly with the write of a hit. The entry of a
#     descriptor includes the lane's write of the descriptor one cycle ahead
#     at the same index, so the forward of a collision write on an invalid
#     entry is checked too;
#   - the tile request of t+8 (section 8.1): the class without the member
#     check, with the same two gaps, the snapshot of t+7, no contended bit,
#     congestion enabled and the window clear in t, no tracked descriptor
#     of the index in t-8 to t-1, and covered and not marked;
#   - the lookup request of t+3 and the decision latency.
# The entry E of a descriptor is the one left by every older tracked
# descriptor, and the initial entries are free, so every stored tag, age,
# path and flag is reached, invalid entries with any other fields included.
#
# Task cover reaches, from reset, a hit at a == G < GAP, a start of the own
# flow at a == G + 1 <= GAP, a collision with G < a <= GAP and one at
# a == GAP with G < GAP, a hit at a == 0 that does not write and one at
# a == 1 that does, a hit on the write of the descriptor one cycle ahead,
# a congestion decision with G below GAP, a fallback hit and a fallback
# collision on an entry older than GAP, a fallback hit with lane_wr_hit_s16
# set, a fallback hit at r == G < GAP and a start of the own flow at
# r == G + 1 <= GAP, a fallback collision with an invalid entry at r == GAP
# with G < GAP and a start at r == GAP + 1, a start of the own flow with
# a > G on an index that is only uncovered and one on an index that is
# marked and not in a run, a fallback hit on an invalid entry at a == 0
# whose write sets it valid, and a fallback collision on the forwarded
# collision write of an invalid entry.
#
# Negative controls, each a bounded check over 20 steps that must fail on a
# copy of asl_lane written by formal.mk: neg_swap swaps GAP and the adaptive
# value in the lane's logic, and neg_fixed never takes the adaptive gap.
# neg_fixed_class runs the fixed copy without the tile request check, so a
# class, decision or write check must fail. neg_mark feeds the mark in
# place of the run flag to the run tests. neg_fwd_valid takes the forwarded
# write of a collision as valid in the age tests, and neg_hit_valid writes
# a hit only when E.ts differs from T, whatever E.valid.
#
# Assumptions (environment):
#   - the store contract that make formal-flt proves: the entry of s8 and
#     the views of s7, s14 and s15 are the in-order entry, a view being the
#     lane's s16 write under the stage's match flag and the store entry
#     otherwise, and flt_dep_s8 is the dependence of section 8.1. The store
#     entry under a taken match is free. Entries change only by the lane's
#     writes, so the sweeper's clears are not in this proof. The cover, mark
#     and run flags and the run age of s8 are free in every cycle, and the
#     run age takes every 12-bit value. Whether the run flag and run age
#     belong to the run key of E, and the runs that the store keeps
#     (section 5.11), are not checked here. No write is dropped, so the
#     entries after a drop are not in this proof;
#   - four store slots on the low index bits, and two tracked descriptors in
#     flight together with the same low bits have the same index;
#   - the standing vector chg_walk_s15 is chg_mask_s15 & S, as in a settled
#     lane (section 6.3), a remap start is in it, so the walk keeps it (the
#     walk is proved by formal-walk), the hash kind is hash, remap or no path
#     with uplink 0 for no path, a grant answers a request and sel_found_s15
#     comes only with a granted descriptor;
#   - GAP is 1 to 3072 in every cycle; the timestamp, GAP and the adaptive
#     inputs are otherwise free and may change in any cycle;
#   - the flow key is zero, because the lane only passes it to the hash.

[tasks]
prove
prove_nocong
cover
neg_swap
neg_fixed
neg_fixed_class
neg_mark
neg_fwd_valid
neg_hit_valid

[options]
prove: mode prove
prove: depth 20
prove_nocong: mode prove
prove_nocong: depth 20
cover: mode cover
cover: depth 20
neg_swap: mode bmc
neg_swap: depth 20
neg_fixed: mode bmc
neg_fixed: depth 20
neg_fixed_class: mode bmc
neg_fixed_class: depth 20
neg_mark: mode bmc
neg_mark: depth 20
neg_fwd_valid: mode bmc
neg_fwd_valid: depth 20
neg_hit_valid: mode bmc
neg_hit_valid: depth 20

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
prove_nocong: read_slang -D LANE_GAP_CONG=0 -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
cover: read_slang -D LANE_GAP_COVER -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
neg_swap: read_slang -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane_swap.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
neg_fixed: read_slang -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane_fixed.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
neg_fixed_class: read_slang -D LANE_GAP_NO_REQ -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane_fixed.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
neg_mark: read_slang -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane_mark.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
neg_fwd_valid: read_slang -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane_fwd_valid.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
neg_hit_valid: read_slang -I . asl_lane_delay.v asl_lane_run.v asl_lane_walk.v asl_lane_hit_valid.v asl_lane_gap_formal.sv --top asl_lane_gap_formal
prep -top asl_lane_gap_formal

[files]
asl_defs.vh rtl/include/asl_defs.vh
asl_lane_delay.v rtl/units/asl_lane_delay.v
asl_lane_run.v rtl/units/asl_lane_run.v
asl_lane_walk.v rtl/units/asl_lane_walk.v
asl_lane.v rtl/units/asl_lane.v
asl_lane_swap.v $LANE_GAP_SRC/asl_lane_swap.v
asl_lane_fixed.v $LANE_GAP_SRC/asl_lane_fixed.v
asl_lane_mark.v $LANE_GAP_SRC/asl_lane_mark.v
asl_lane_fwd_valid.v $LANE_GAP_SRC/asl_lane_fwd_valid.v
asl_lane_hit_valid.v $LANE_GAP_SRC/asl_lane_hit_valid.v
asl_lane_gap_formal.sv dv/formal/lane_gap/asl_lane_gap_formal.sv
