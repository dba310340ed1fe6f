# ============================================================================
# unit.mk : top-level latency and reset tests, one per build
# ============================================================================

LATENCY_BUILDS  := full hash_flowlet hash_only
LATENCY_TESTS   := $(addprefix test-latency_,$(LATENCY_BUILDS))
LATENCY_BINS    := $(foreach build,$(LATENCY_BUILDS),$(BUILD)/latency/$(build)/Vasl_top)
LATENCY_SOURCES := $(wildcard rtl/*.v rtl/*.f rtl/units/*.v rtl/units/*.f rtl/lib/*.v) \
                   $(wildcard rtl/include/*.vh) dv/unit/latency/tb_latency.cpp

UNIT_TESTS += $(LATENCY_TESTS)

$(LATENCY_TESTS): test-latency_%: $(BUILD)/latency/%/Vasl_top
	@dv/scripts/run_test.sh $(BUILD)/results latency_$* 180 $< +verilator+rand+reset+2 +verilator+seed+7 +build=$*

$(LATENCY_BINS): $(BUILD)/latency/%/Vasl_top: $(LATENCY_SOURCES) $(SVA_FILES)
	@mkdir -p $(BUILD)/latency/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/latency/$* --top-module asl_top -o Vasl_top \
	  -f rtl/asl_$*.f $(SVA_FILES) dv/unit/latency/tb_latency.cpp
