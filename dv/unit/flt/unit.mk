# ============================================================================
# unit.mk : flowlet store and lane unit tests
# ============================================================================

FLT_DIR  := $(BUILD)/flt
FLT_BIN  := $(FLT_DIR)/Vasl_flt
FLT_RTL  := rtl/lib/asl_ram_sp.v $(shell cat rtl/units/asl_flt.f)
FLT_DEPS := $(FLT_RTL) rtl/include/asl_defs.vh dv/sva/asl_flt_sva.sv dv/unit/flt/tb_flt.cpp \
            dv/unit/flt/flt_bench.h dv/unit/flt/flt_wbuf_model.h

UNIT_TESTS += test-flt_unit
.PHONY: test-flt_unit

# The testbench corrupts bank words directly, so the model is built with
# public access to the RAM arrays.
$(FLT_BIN): $(FLT_DEPS)
	@mkdir -p $(FLT_DIR)
	$(VERILATOR) $(VFLAGS) --public-flat-rw --Mdir $(FLT_DIR) --top-module asl_flt -o Vasl_flt \
	  $(FLT_RTL) dv/sva/asl_flt_sva.sv dv/unit/flt/tb_flt.cpp >$(FLT_DIR)/build.log 2>&1 \
	  || { cat $(FLT_DIR)/build.log; exit 1; }

test-flt_unit: $(FLT_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results flt_unit 120 $(FLT_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+21 +seed=21

# ---------------------------------------------------------------- sweeper window
FLT_SWEEP_DIR  := $(BUILD)/flt_sweep
FLT_SWEEP_BIN  := $(FLT_SWEEP_DIR)/Vasl_flt
FLT_SWEEP_DEPS := $(FLT_RTL) rtl/include/asl_defs.vh dv/sva/asl_flt_sva.sv dv/unit/flt/tb_flt_sweep.cpp \
                  dv/unit/flt/flt_bench.h dv/unit/flt/flt_wbuf_model.h

UNIT_TESTS += test-flt_sweep
.PHONY: test-flt_sweep

# Two rows per bank, so the sweeper comes back to a row every few cycles.
$(FLT_SWEEP_BIN): $(FLT_SWEEP_DEPS)
	@mkdir -p $(FLT_SWEEP_DIR)
	$(VERILATOR) $(VFLAGS) --public-flat-rw --Mdir $(FLT_SWEEP_DIR) --top-module asl_flt -o Vasl_flt \
	  -GROWS=2 -GROW_W=1 \
	  $(FLT_RTL) dv/sva/asl_flt_sva.sv dv/unit/flt/tb_flt_sweep.cpp >$(FLT_SWEEP_DIR)/build.log 2>&1 \
	  || { cat $(FLT_SWEEP_DIR)/build.log; exit 1; }

test-flt_sweep: $(FLT_SWEEP_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results flt_sweep 180 $(FLT_SWEEP_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+23 +seed=23

# ---------------------------------------------------------------- lane with its store
# One build serves lane_flt and lane_gap, which differ in the adaptive gap
# stimulus chosen by +mode. lane_gap is declared in dv/unit/gap/unit.mk.
LANE_FLT_DIR  := $(BUILD)/lane_flt
LANE_FLT_BIN  := $(LANE_FLT_DIR)/Vasl_lane_flt_pair
LANE_FLT_RTL  := $(FLT_RTL) $(shell cat rtl/units/asl_lane.f)
LANE_FLT_DEPS := $(LANE_FLT_RTL) rtl/include/asl_defs.vh dv/sva/asl_flt_sva.sv dv/sva/asl_lane_sva.sv \
                 dv/unit/flt/asl_lane_flt_pair.sv dv/unit/flt/tb_lane_flt.cpp dv/unit/flt/flt_wbuf_model.h

UNIT_TESTS += test-lane_flt
.PHONY: test-lane_flt

$(LANE_FLT_BIN): $(LANE_FLT_DEPS)
	@mkdir -p $(LANE_FLT_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(LANE_FLT_DIR) --top-module asl_lane_flt_pair -o Vasl_lane_flt_pair \
	  $(LANE_FLT_RTL) dv/sva/asl_flt_sva.sv dv/sva/asl_lane_sva.sv dv/unit/flt/asl_lane_flt_pair.sv \
	  dv/unit/flt/tb_lane_flt.cpp >$(LANE_FLT_DIR)/build.log 2>&1 \
	  || { cat $(LANE_FLT_DIR)/build.log; exit 1; }

test-lane_flt: $(LANE_FLT_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results lane_flt 300 $(LANE_FLT_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+29 +mode=flt +seed=29
