rtl/units/asl_chg_wsum.v
rtl/units/asl_chg_mod.v
rtl/units/asl_chg_wsel.v
rtl/units/asl_chg_bank.v
rtl/units/asl_chg_lane.v
rtl/units/asl_chg.v
