rtl/units/asl_sel.v
