# ============================================================================
# asl_chg_bank_macros.tcl : macro placement of a member bank
# ============================================================================
# Every pin of fakeram7_256x256 is on its left edge, with clk at the top end.
# The bank's four macros stand in two abutting pairs against the left and
# right die edges, as in the lane's columns, with every pin edge toward the
# cells between them. The ports sit on the top and bottom edges over that
# channel (ASL_PINS_ARGS_asl_chg_bank).
#
# The upper macro of a pair is turned upside down, so that both clk pins
# (0.264 um from their end) meet at the abutment. Upright, the upper macro's
# rd_out[0] sits 0.048 um above the lower macro, and its M4 route broke the
# spacing rule to that macro in both pairs.

# ---------------------------------------------------------------- left pair
place_macro -macro_name {g_macro\[0\].u_replica/g_256x256.u_macro} -location {3.026 6.288}   -orientation MY
place_macro -macro_name {g_macro\[1\].u_replica/g_256x256.u_macro} -location {3.026 90.288}  -orientation R180

# ---------------------------------------------------------------- right pair
place_macro -macro_name {g_macro\[2\].u_replica/g_256x256.u_macro} -location {113.788 6.288}  -orientation R0
place_macro -macro_name {g_macro\[3\].u_replica/g_256x256.u_macro} -location {113.788 90.288} -orientation MX
