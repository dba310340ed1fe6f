# ============================================================================
# unit.mk : lane remap walk unit test
# ============================================================================

LANE_BUILD    := $(BUILD)/lane
LANE_WALK_RTL := rtl/units/asl_lane_walk.v

UNIT_TESTS += test-lane_walk

# ---------------------------------------------------------------- builds
$(LANE_BUILD)/walk/Vasl_lane_walk: $(LANE_WALK_RTL) rtl/include/asl_defs.vh dv/unit/lane/tb_lane_walk.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(LANE_BUILD)/walk --top-module asl_lane_walk \
	    $(LANE_WALK_RTL) dv/unit/lane/tb_lane_walk.cpp

# ---------------------------------------------------------------- tests
.PHONY: test-lane_walk

test-lane_walk: $(LANE_BUILD)/walk/Vasl_lane_walk
	@dv/scripts/run_test.sh $(BUILD)/results lane_walk 120 $<
