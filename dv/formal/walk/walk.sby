# ============================================================================
# walk.sby : remap walk rule over two nested vectors
# ============================================================================
# Result: proved for every input (smtbmc with bitwuzla, mode prove at depth
# 1). The harness holds no state, so the basecase of step 0 covers every
# value and the k-induction step adds nothing. Two instances of
# asl_lane_walk at the full 64 uplinks take the same free start o and free
# vectors V1 and V2, with V2 assumed to hold no uplink that V1 lacks. The
# paths are p1 and p2.
#
# walk          must pass:
#   a_in_vec      p1 is in V1 when V1 is not empty (a_in_vec_two: p2, V2)
#   a_first       no uplink of V1 lies cyclically from o (inclusive) to p1
#                 (exclusive), the rule of specification section 6.3
#                 (a_first_two: the same for V2 and p2)
#   a_subset      when V1 is not empty and p1 is in V2, p2 equals p1
# neg_lowest    the walk replaced by the lowest uplink of V, whatever o is,
#               which must fail on a_first.
# neg_superset  V2 allowed to hold uplinks outside V1, which must fail on
#               a_subset.
#
# With V1 = UM of a descriptor and V2 = UM of a later descriptor of the same
# lane with no settled cycle in between, V2 is a subset of V1 (section 6.4),
# so a remap path that is still standing is kept when both take the same
# start o. The case in which UM is empty and the walk runs over L is not
# covered, because L of the two descriptors need not be nested.
#
# Not proved here:
#   - that both descriptors take the same start o. The start depends only on
#     B, which holds while the lane is unsettled, the weights and the
#     dividend, but that the select chain (asl_chg_wsum, asl_chg_mod and
#     asl_chg_wsel) gives equal starts for equal inputs is not proved. A
#     task with two copies of the chain, fed each cycle with free inputs
#     that are assumed equal for one tracked descriptor, was tried and left
#     out because it did not close: at PATHS = 16 smtbmc with bitwuzla was
#     still on the basecase of step 4, the first checked step, after 5
#     minutes, at PATHS = 8 the same after 4 minutes, and abc pdr at
#     PATHS = 16 timed out on frame 4 after 4 minutes. The start itself is
#     proved against the specification by formal-chg_select at PATHS = 16.
#   - the updates of B and U (section 6.4) and the choice of kind and of V
#     (section 6.3). These are checked in simulation by the bound assertions
#     of asl_chg_sva (a_settled_take, a_unsettled_base, a_unsettled_stand,
#     a_stand_in_base and the kind and walk checks), not by a proof.

[tasks]
walk
neg_lowest
neg_superset

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read -formal asl_lane_walk.v asl_walk_formal.sv
neg_lowest: chparam -set CONTROL 1 asl_walk_formal
neg_superset: chparam -set CONTROL 2 asl_walk_formal
prep -top asl_walk_formal

[files]
rtl/include/asl_defs.vh
rtl/units/asl_lane_walk.v
dv/formal/walk/asl_walk_formal.sv
