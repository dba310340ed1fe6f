rtl/units/asl_ctb.v
