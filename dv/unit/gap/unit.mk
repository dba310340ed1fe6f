# ============================================================================
# unit.mk : adaptive gap unit tests
# ============================================================================

GAP_DIR  := $(BUILD)/gap
GAP_BIN  := $(GAP_DIR)/Vasl_gap
GAP_RTL  := rtl/lib/asl_ram_rf.v rtl/units/asl_ctb_queue.v $(shell cat rtl/units/asl_gap.f)
GAP_DEPS := $(GAP_RTL) rtl/include/asl_defs.vh dv/sva/asl_gap_sva.sv dv/unit/gap/tb_gap.cpp

UNIT_TESTS += test-gap_directed test-gap_random
.PHONY: test-gap_directed test-gap_random

$(GAP_BIN): $(GAP_DEPS)
	@mkdir -p $(GAP_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(GAP_DIR) --top-module asl_gap -o Vasl_gap \
	  $(GAP_RTL) dv/sva/asl_gap_sva.sv dv/unit/gap/tb_gap.cpp >$(GAP_DIR)/build.log 2>&1 \
	  || { cat $(GAP_DIR)/build.log; exit 1; }

test-gap_directed: $(GAP_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results gap_directed 60 $(GAP_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+41 +mode=directed +seed=41

test-gap_random: $(GAP_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results gap_random 300 $(GAP_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+42 +mode=random +seed=42 +cycles=200000

# ---------------------------------------------------------------- lane with its own gap
LANE_GAP_DIR  := $(BUILD)/lane_gap
LANE_GAP_BIN  := $(LANE_GAP_DIR)/Vasl_lane_gap_pair
LANE_GAP_RTL  := rtl/lib/asl_ram_sp.v $(shell cat rtl/units/asl_flt.f) $(shell cat rtl/units/asl_lane.f)
LANE_GAP_DEPS := $(LANE_GAP_RTL) rtl/include/asl_defs.vh dv/sva/asl_flt_sva.sv dv/sva/asl_lane_sva.sv \
                 dv/unit/gap/asl_lane_gap_pair.sv dv/unit/gap/tb_lane_gap.cpp

UNIT_TESTS += test-lane_gap
.PHONY: test-lane_gap

$(LANE_GAP_BIN): $(LANE_GAP_DEPS)
	@mkdir -p $(LANE_GAP_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(LANE_GAP_DIR) --top-module asl_lane_gap_pair -o Vasl_lane_gap_pair \
	  $(LANE_GAP_RTL) dv/sva/asl_flt_sva.sv dv/sva/asl_lane_sva.sv dv/unit/gap/asl_lane_gap_pair.sv \
	  dv/unit/gap/tb_lane_gap.cpp >$(LANE_GAP_DIR)/build.log 2>&1 \
	  || { cat $(LANE_GAP_DIR)/build.log; exit 1; }

test-lane_gap: $(LANE_GAP_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results lane_gap 300 $(LANE_GAP_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+43 +seed=43
