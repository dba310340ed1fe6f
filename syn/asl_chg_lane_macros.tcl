# ============================================================================
# asl_chg_lane_macros.tcl : bank placement of the lane parent
# ============================================================================
# Each bank part has its ports on its top and bottom edges, so the two banks
# stand one above the other in the middle of the die, with a band of cells
# below, between and above them and a 25 um strip on either side that joins
# the bands.
place_macro -macro_name {g_bank\[0\].u_bank} -location {25 40}  -orientation R0
place_macro -macro_name {g_bank\[1\].u_bank} -location {25 271} -orientation R0
