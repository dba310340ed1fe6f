# ============================================================================
# unit.mk : asl_hash unit test against zlib
# ============================================================================

HASH_BIN     := $(BUILD)/hash/Vasl_hash
HASH_SOURCES := $(shell cat rtl/units/asl_hash.f) dv/unit/hash/tb_hash.cpp

UNIT_TESTS += test-hash

test-hash: $(HASH_BIN)
	@dv/scripts/run_test.sh $(BUILD)/results hash 120 $(HASH_BIN) +verilator+rand+reset+2 +verilator+seed+11

$(HASH_BIN): $(HASH_SOURCES) $(SVA_FILES) rtl/include/asl_defs.vh
	@mkdir -p $(BUILD)/hash
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/hash --top-module asl_hash -o Vasl_hash \
	  -f rtl/units/asl_hash.f $(SVA_FILES) dv/unit/hash/tb_hash.cpp
