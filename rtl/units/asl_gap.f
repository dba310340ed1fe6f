rtl/units/asl_gap.v
