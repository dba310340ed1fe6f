rtl/units/asl_dre.v
