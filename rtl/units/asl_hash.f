rtl/units/asl_hash.v
