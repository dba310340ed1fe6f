# ============================================================================
# unit.mk : asl_age unit test
# ============================================================================

AGE_DIR  := $(BUILD)/age
AGE_SRCS := $(shell cat rtl/units/asl_age.f) dv/sva/asl_age_sva.sv

UNIT_TESTS += test-age

$(AGE_DIR)/Vasl_age: $(AGE_SRCS) dv/unit/age/tb_age.cpp rtl/include/asl_defs.vh
	@mkdir -p $(AGE_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(AGE_DIR) --top-module asl_age \
	  $(AGE_SRCS) dv/unit/age/tb_age.cpp -o Vasl_age

test-age: $(AGE_DIR)/Vasl_age
	@dv/scripts/run_test.sh $(BUILD)/results age 120 $< +verilator+rand+reset+2 +verilator+seed+11
