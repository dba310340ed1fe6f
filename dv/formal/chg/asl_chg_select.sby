[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read -formal asl_chg_mod.v asl_chg_kth.v asl_chg_formal.sv
prep -top asl_chg_formal

[files]
rtl/include/asl_defs.vh
rtl/units/asl_chg_mod.v
rtl/units/asl_chg_kth.v
dv/formal/chg/asl_chg_formal.sv
