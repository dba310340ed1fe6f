rtl/units/asl_csr.v
