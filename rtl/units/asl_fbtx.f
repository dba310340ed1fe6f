rtl/units/asl_fbtx.v
