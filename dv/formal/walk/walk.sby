# ============================================================================
# walk.sby : remap path of a flow held while the lane is not settled
# ============================================================================
# Result: undecided. No task has finished: the prove task was still at the
# basecase of step 7, the first checked step, after 7 minutes with bitwuzla,
# and runs of the same task with yices and with abc pdr were stopped after 3
# and 4 minutes without a result. The solver must show that the select chain
# gives the same start for two descriptors of equal inputs, which it does not
# manage at this size. Until a task finishes, formal-walk fails on its
# time-out. A pass would be unbounded (k-induction, depth 10). The harness runs asl_chg_wsum, asl_chg_mod and
# asl_chg_wsel at PATHS = 16 and asl_lane_walk (64 uplinks, the upper 48 bits
# of its vector held at 0), with the base B and standing vector U updated by
# the rule of specification section 6.4 from a free snapshot and a free
# settled flag, both from any start value. Every cycle carries one flow whose
# members, slot member, dividend and weights are free constants.
#
# prove       a_path_held: a descriptor of a cycle that is not settled, whose
#             predecessor (one cycle earlier) found a path p that is up in the
#             descriptor's snapshot and whose UM is not empty, takes p with
#             the same kind. a_walk_in_range: the walk stays below PATHS.
# neg_live    the walk over L in place of UM, which must fail.
# neg_divide  the walk over L and the start divided over L in place of BM,
#             the rule before the base was kept, which must fail.
#
# Two descriptors of the flow at c1 < c2 with no settled cycle in (c1, c2],
# p1 up in every cycle from c1 to c2 and UM not empty at c2 also have UM not
# empty in every cycle between (U only loses uplinks), so a_path_held applied
# once per cycle gives p2 = p1. The step from one cycle to the next is what
# is proved. The chain is a pure pipeline of each descriptor's own values, so
# descriptors of other flows between c1 and c2 do not change the result, but
# the harness does not prove that. Only PATHS = 16 is proved, and the weights
# are assumed to be 1 to 15.

[tasks]
prove
neg_live
neg_divide

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read -formal asl_chg_wsum.v asl_chg_mod.v asl_chg_wsel.v asl_lane_walk.v asl_walk_formal.sv
neg_live: chparam -set CONTROL 1 asl_walk_formal
neg_divide: chparam -set CONTROL 2 asl_walk_formal
prep -top asl_walk_formal

[files]
rtl/include/asl_defs.vh
rtl/units/asl_chg_wsum.v
rtl/units/asl_chg_mod.v
rtl/units/asl_chg_wsel.v
rtl/units/asl_lane_walk.v
dv/formal/walk/asl_walk_formal.sv
