rtl/units/asl_sel.v
rtl/units/asl_sel_tile.v
rtl/units/asl_sel_tie.v
rtl/units/asl_sel_first.v
rtl/units/asl_sel_many.v
