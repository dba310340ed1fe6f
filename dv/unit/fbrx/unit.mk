# ============================================================================
# unit.mk : shim ingress unit test
# ============================================================================

FBRX_DIR := $(BUILD)/fbrx
FBRX_BIN := $(FBRX_DIR)/Vasl_fbrx
FBRX_RTL := $(shell cat rtl/units/asl_fbrx.f)

UNIT_TESTS += test-fbrx
.PHONY: test-fbrx

$(FBRX_BIN): $(FBRX_RTL) rtl/include/asl_defs.vh dv/sva/asl_fbrx_sva.sv dv/unit/fbrx/tb_fbrx.cpp
	@mkdir -p $(FBRX_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(FBRX_DIR) --top-module asl_fbrx -o Vasl_fbrx \
	  $(FBRX_RTL) dv/sva/asl_fbrx_sva.sv dv/unit/fbrx/tb_fbrx.cpp >$(FBRX_DIR)/build.log 2>&1 \
	  || { cat $(FBRX_DIR)/build.log; exit 1; }

test-fbrx: $(FBRX_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results fbrx 60 $(FBRX_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+21 +seed=21
