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
# The lane and store build of dv/unit/flt/unit.mk, with a free adaptive
# value. The path is spelled out, so the rule does not depend on the order
# in which the unit.mk files are read.
UNIT_TESTS += test-lane_gap
.PHONY: test-lane_gap

test-lane_gap: $(BUILD)/lane_flt/Vasl_lane_flt_pair
	@dv/scripts/run_test.sh $(BUILD)/results lane_gap 300 $(BUILD)/lane_flt/Vasl_lane_flt_pair \
	  +verilator+rand+reset+2 +verilator+seed+43 +mode=gap +seed=43
