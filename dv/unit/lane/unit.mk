# ============================================================================
# unit.mk : lane remap walk and hash path unit tests
# ============================================================================

LANE_BUILD    := $(BUILD)/lane
LANE_WALK_RTL := rtl/units/asl_lane_walk.v
LANE_BASE_RTL := rtl/lib/asl_ram_sp.v $(filter-out rtl/units/asl_chg.v,$(shell cat rtl/units/asl_chg.f))
LANE_BASE_SVA := dv/sva/asl_chg_sva.sv

UNIT_TESTS += test-lane_walk test-chg_base

# ---------------------------------------------------------------- builds
$(LANE_BUILD)/walk/Vasl_lane_walk: $(LANE_WALK_RTL) rtl/include/asl_defs.vh dv/unit/lane/tb_lane_walk.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(LANE_BUILD)/walk --top-module asl_lane_walk \
	    $(LANE_WALK_RTL) dv/unit/lane/tb_lane_walk.cpp

# The lane's member words come from the commit buffer, so the replica
# macros are never written and their contents never reach the outputs.
$(LANE_BUILD)/base/Vasl_chg_lane: $(LANE_BASE_RTL) $(LANE_BASE_SVA) rtl/include/asl_defs.vh \
                                  dv/unit/lane/tb_chg_base.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(LANE_BUILD)/base --top-module asl_chg_lane \
	    $(LANE_BASE_RTL) $(LANE_BASE_SVA) dv/unit/lane/tb_chg_base.cpp

# ---------------------------------------------------------------- tests
.PHONY: test-lane_walk test-chg_base

test-lane_walk: $(LANE_BUILD)/walk/Vasl_lane_walk
	@dv/scripts/run_test.sh $(BUILD)/results lane_walk 120 $<

test-chg_base: $(LANE_BUILD)/base/Vasl_chg_lane
	@dv/scripts/run_test.sh $(BUILD)/results chg_base 300 $< \
	  +verilator+rand+reset+2 +verilator+seed+31 +seed=31 +cycles=400000
