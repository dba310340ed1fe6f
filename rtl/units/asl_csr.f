rtl/units/asl_csr_cnt.v
rtl/units/asl_csr_stat.v
rtl/units/asl_csr_skew.v
rtl/units/asl_csr.v
