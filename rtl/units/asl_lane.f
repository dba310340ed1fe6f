rtl/units/asl_lane.v
rtl/units/asl_lane_delay.v
rtl/units/asl_lane_run.v
rtl/units/asl_lane_walk.v
