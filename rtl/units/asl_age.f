rtl/units/asl_age.v
