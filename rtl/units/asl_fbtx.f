rtl/units/asl_fbtx_pick.v
rtl/units/asl_fbtx.v
