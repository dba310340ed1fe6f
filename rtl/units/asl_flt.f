rtl/units/asl_flt_first.v
rtl/units/asl_flt_wbuf.v
rtl/units/asl_flt_sweep.v
rtl/units/asl_flt_mark.v
rtl/units/asl_flt.v
