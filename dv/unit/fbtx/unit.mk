# ============================================================================
# unit.mk : to-leaf table and pick port unit tests
# ============================================================================

FBTX_DIR  := $(BUILD)/fbtx
FBTX_BIN  := $(FBTX_DIR)/Vasl_fbtx_tb
FBTX_RTL  := rtl/lib/asl_ram_rf.v rtl/lib/asl_onehot_mux.v $(shell cat rtl/units/asl_ctb.f rtl/units/asl_fbtx.f) \
             dv/unit/fbtx/asl_fbtx_tb.v
FBTX_SVA  := dv/sva/asl_ctb_sva.sv dv/sva/asl_ctb_tol_sva.sv dv/sva/asl_fbtx_sva.sv
FBTX_DEPS := $(FBTX_RTL) $(FBTX_SVA) rtl/include/asl_defs.vh dv/unit/fbtx/fbtx_tb.vlt \
             dv/unit/fbtx/tb_fbtx.cpp
FBTX_RUN  := +verilator+rand+reset+2

UNIT_TESTS += test-fbtx_random test-fbtx_race test-fbtx_dense test-fbtx_pend
.PHONY: test-fbtx_random test-fbtx_race test-fbtx_dense test-fbtx_pend

$(FBTX_BIN): $(FBTX_DEPS)
	@mkdir -p $(FBTX_DIR)
	$(VERILATOR) $(VFLAGS) --vpi --Mdir $(FBTX_DIR) --top-module asl_fbtx_tb -o Vasl_fbtx_tb \
	  dv/unit/fbtx/fbtx_tb.vlt $(FBTX_RTL) $(FBTX_SVA) dv/unit/fbtx/tb_fbtx.cpp \
	  >$(FBTX_DIR)/build.log 2>&1 || { cat $(FBTX_DIR)/build.log; exit 1; }

test-fbtx_random: $(FBTX_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results fbtx_random 300 $(FBTX_BIN) \
	  $(FBTX_RUN) +verilator+seed+61 +mode=random +seed=61

test-fbtx_race: $(FBTX_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results fbtx_race 300 $(FBTX_BIN) \
	  $(FBTX_RUN) +verilator+seed+62 +mode=race +seed=62

test-fbtx_dense: $(FBTX_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results fbtx_dense 300 $(FBTX_BIN) \
	  $(FBTX_RUN) +verilator+seed+63 +mode=dense +seed=63

test-fbtx_pend: $(FBTX_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results fbtx_pend 300 $(FBTX_BIN) \
	  $(FBTX_RUN) +verilator+seed+64 +mode=pend +seed=64
