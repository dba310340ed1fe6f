rtl/units/asl_flt.v
