rtl/units/asl_skew.v
