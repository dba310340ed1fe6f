rtl/units/asl_gap_clamp.v
rtl/units/asl_gap_age.v
rtl/units/asl_gap_read.v
rtl/units/asl_gap_info.v
rtl/units/asl_gap_queue.v
rtl/units/asl_gap.v
