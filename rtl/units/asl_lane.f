rtl/units/asl_lane.v
