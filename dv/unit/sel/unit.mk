# ============================================================================
# unit.mk : tile arbitration and selector unit tests
# ============================================================================

SEL_DIR  := $(BUILD)/sel
SEL_BIN  := $(SEL_DIR)/Vasl_sel
SEL_RTL  := rtl/lib/asl_cg.v $(shell cat rtl/units/asl_sel.f)
SEL_DEPS := $(SEL_RTL) rtl/include/asl_defs.vh dv/sva/asl_sel_sva.sv dv/unit/sel/tb_sel.cpp

UNIT_TESTS += test-sel_directed test-sel_random
.PHONY: test-sel_directed test-sel_random

$(SEL_BIN): $(SEL_DEPS)
	@mkdir -p $(SEL_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(SEL_DIR) --top-module asl_sel -o Vasl_sel \
	  $(SEL_RTL) dv/sva/asl_sel_sva.sv dv/unit/sel/tb_sel.cpp >$(SEL_DIR)/build.log 2>&1 \
	  || { cat $(SEL_DIR)/build.log; exit 1; }

test-sel_directed: $(SEL_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results sel_directed 60 $(SEL_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+21 +mode=directed +seed=21

test-sel_random: $(SEL_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results sel_random 60 $(SEL_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+22 +mode=random +seed=22 +cycles=300000
