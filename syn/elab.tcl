# ============================================================================
# elab.tcl : Yosys structural checks of one build
# ============================================================================
# Macros and the clock gate are black boxes, so every latch left is a fault.

yosys read_slang -DASL_MACROS -f $::env(ASL_BUILD_F) syn/asl_macros_bb.v --top asl_top
yosys hierarchy -check -top asl_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys log "ELAB PASS"
