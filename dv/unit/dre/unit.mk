# ============================================================================
# unit.mk : estimator unit tests
# ============================================================================

DRE_DIR  := $(BUILD)/dre
DRE_BIN  := $(DRE_DIR)/Vasl_dre
DRE_RTL  := rtl/lib/asl_cg.v $(shell cat rtl/units/asl_dre.f)
DRE_DEPS := $(DRE_RTL) rtl/include/asl_defs.vh dv/sva/asl_dre_sva.sv dv/unit/dre/tb_dre.cpp

UNIT_TESTS += test-dre_directed test-dre_random
.PHONY: test-dre_directed test-dre_random

$(DRE_BIN): $(DRE_DEPS)
	@mkdir -p $(DRE_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(DRE_DIR) --top-module asl_dre -o Vasl_dre \
	  $(DRE_RTL) dv/sva/asl_dre_sva.sv dv/unit/dre/tb_dre.cpp >$(DRE_DIR)/build.log 2>&1 \
	  || { cat $(DRE_DIR)/build.log; exit 1; }

test-dre_directed: $(DRE_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results dre_directed 60 $(DRE_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+11 +mode=directed +seed=11

test-dre_random: $(DRE_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results dre_random 60 $(DRE_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+12 +mode=random +seed=12 +cycles=1000000
