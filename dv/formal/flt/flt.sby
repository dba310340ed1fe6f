# ============================================================================
# flt.sby : flowlet store order proof at 16 entries
# ============================================================================
# Bounded model check from reset with the init clear and write-buffer drops
# assumed away, lane timestamps equal to the current quantum and a constant
# gap. The run for depth 24 with abc bmc3 had passed steps 0 to 21 after
# 7.5 minutes and needs well over 30 minutes for the last steps.

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read -formal -I . asl_ram_sp.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt.v
read -formal -I . asl_flt_formal.sv
prep -top asl_flt_formal

[files]
rtl/include/asl_defs.vh
rtl/lib/asl_ram_sp.v
rtl/units/asl_flt_wbuf.v
rtl/units/asl_flt_sweep.v
rtl/units/asl_flt.v
dv/formal/flt/asl_flt_formal.sv
