# ============================================================================
# unit.mk : skew measurement unit tests
# ============================================================================

SKEW_DIR  := $(BUILD)/skew_unit
SKEW_BIN  := $(SKEW_DIR)/Vasl_skew
SKEW_RTL  := rtl/lib/asl_ram_rf.v rtl/lib/asl_onehot_mux.v $(shell cat rtl/units/asl_skew.f)
SKEW_DEPS := $(SKEW_RTL) rtl/include/asl_defs.vh dv/sva/asl_skew_sva.sv \
             dv/unit/skew/skew_tb.vlt dv/unit/skew/tb_skew.cpp
SKEW_RUN  := +verilator+rand+reset+2

UNIT_TESTS += test-skew_directed test-skew_random test-skew_hot
.PHONY: test-skew_directed test-skew_random test-skew_hot

$(SKEW_BIN): $(SKEW_DEPS)
	@mkdir -p $(SKEW_DIR)
	$(VERILATOR) $(VFLAGS) --vpi --Mdir $(SKEW_DIR) --top-module asl_skew -o Vasl_skew \
	  dv/unit/skew/skew_tb.vlt $(SKEW_RTL) dv/sva/asl_skew_sva.sv dv/unit/skew/tb_skew.cpp \
	  >$(SKEW_DIR)/build.log 2>&1 || { cat $(SKEW_DIR)/build.log; exit 1; }

test-skew_directed: $(SKEW_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results skew_directed 60 $(SKEW_BIN) \
	  $(SKEW_RUN) +verilator+seed+61 +mode=directed +seed=61

test-skew_random: $(SKEW_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results skew_random 240 $(SKEW_BIN) \
	  $(SKEW_RUN) +verilator+seed+62 +mode=random +seed=62 +cycles=1000000

# Two leaves at high arrival rates, so most samples take a forwarded state.
test-skew_hot: $(SKEW_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results skew_hot 240 $(SKEW_BIN) \
	  $(SKEW_RUN) +verilator+seed+63 +mode=hot +seed=63 +cycles=500000
