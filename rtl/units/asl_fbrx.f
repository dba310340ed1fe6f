rtl/units/asl_fbrx.v
