# ============================================================================
# asl_chg_select.sby : weighted remap select and modulo, k-induction
# ============================================================================
# Result: unbounded. Every task is a k-induction proof (smtbmc with
# bitwuzla) with a basecase over the same depth: depth 5 for the select
# tasks and depth 4 for the modulo. The harness holds only input history,
# and the induction closes at these depths with no further invariant. The
# proof holds only when every task reports PASS.
#
# select tasks: asl_chg_wsum and asl_chg_wsel at PATHS = 16 (two blocks of
# 8). The live vector and weights of a descriptor are free in s10 and carried
# to s14 by the harness, so each descriptor keeps its own vector while its
# neighbours take others. The part is free in s14 below 2W, which makes it k
# or k + W for every k below W.
#   sums        a_wsum and a_bsum (W and the block sums in s11) and
#               a_found (found exactly when W is not 0)
#   m00 to m15  a_pick: when the reference member of the descriptor in s14
#               is c (live, with P(c) <= k < P(c) + w[c]), found is high and
#               the path is c. Task mNN takes c = NN. A single run over all
#               members did not finish within 15 minutes, so the choice is
#               split by member. Only the descriptor in s14 of the checked
#               cycle is held to member c, and the tasks together cover
#               every descriptor with W not 0.
#
# modulo task: asl_chg_mod at PATHS = 4, with the dividend and W free in s11
# and carried to s14 by the harness.
#   a_zero      part is 0 when W is 0
#   a_below     part is below 2W
#   a_class     part equals k or k + W, with k = div mod W
#
# Assumptions (environment):
#   - every weight is 1 to 15, as the WEIGHT registers hold;
#   - W is at most PATHS * 15 (60 at 4 paths), the largest live total;
#   - the part given to the select is 0 when W is 0, as the modulo gives.
# Only these two sizes are proved. The 64-path build is covered by the unit
# tests alone.

[tasks]
sums select
m00 select pick
m01 select pick
m02 select pick
m03 select pick
m04 select pick
m05 select pick
m06 select pick
m07 select pick
m08 select pick
m09 select pick
m10 select pick
m11 select pick
m12 select pick
m13 select pick
m14 select pick
m15 select pick
modulo

[options]
mode prove
select: depth 5
modulo: depth 4

[engines]
smtbmc bitwuzla

[script]
select: read -formal asl_chg_wsum.v asl_chg_wsel.v asl_chg_select_formal.sv
m00: chparam -set MEMBER 0 asl_chg_select_formal
m01: chparam -set MEMBER 1 asl_chg_select_formal
m02: chparam -set MEMBER 2 asl_chg_select_formal
m03: chparam -set MEMBER 3 asl_chg_select_formal
m04: chparam -set MEMBER 4 asl_chg_select_formal
m05: chparam -set MEMBER 5 asl_chg_select_formal
m06: chparam -set MEMBER 6 asl_chg_select_formal
m07: chparam -set MEMBER 7 asl_chg_select_formal
m08: chparam -set MEMBER 8 asl_chg_select_formal
m09: chparam -set MEMBER 9 asl_chg_select_formal
m10: chparam -set MEMBER 10 asl_chg_select_formal
m11: chparam -set MEMBER 11 asl_chg_select_formal
m12: chparam -set MEMBER 12 asl_chg_select_formal
m13: chparam -set MEMBER 13 asl_chg_select_formal
m14: chparam -set MEMBER 14 asl_chg_select_formal
m15: chparam -set MEMBER 15 asl_chg_select_formal
select: prep -top asl_chg_select_formal
modulo: read -formal asl_chg_mod.v asl_chg_mod_formal.sv
modulo: prep -top asl_chg_mod_formal

[files]
rtl/include/asl_defs.vh
select: rtl/units/asl_chg_wsum.v
select: rtl/units/asl_chg_wsel.v
select: dv/formal/chg/asl_chg_select_formal.sv
modulo: rtl/units/asl_chg_mod.v
modulo: dv/formal/chg/asl_chg_mod_formal.sv
