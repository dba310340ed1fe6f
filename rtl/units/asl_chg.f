rtl/units/asl_chg.v
