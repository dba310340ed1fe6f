# ============================================================================
# unit.mk : group table unit tests
# ============================================================================

CHG_BUILD := $(BUILD)/chg
CHG_RTL   := $(shell cat rtl/units/asl_chg.f)
CHG_LIB   := rtl/lib/asl_ram_sp.v rtl/lib/asl_cg.v
CHG_SVA   := dv/sva/asl_chg_sva.sv

# Weighted remap: the modulo alone, and the sum, modulo and select chained
# under a harness with its own bound checker.
CHG_MOD_RTL   := $(filter rtl/units/asl_chg_mod%,$(CHG_RTL))
CHG_WSEL_RTL  := $(filter rtl/units/asl_chg_wsum% rtl/units/asl_chg_mod% rtl/units/asl_chg_wsel%,$(CHG_RTL))
CHG_WSEL_HARN := dv/unit/chg/asl_chg_wsel_tb.v dv/unit/chg/asl_chg_wsel_tb_sva.sv

UNIT_TESTS += test-chg_mod test-chg_wsel test-chg_tables

# ---------------------------------------------------------------- builds
$(CHG_BUILD)/mod/Vasl_chg_mod: $(CHG_MOD_RTL) $(CHG_SVA) rtl/include/asl_defs.vh dv/unit/chg/tb_chg_mod.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(CHG_BUILD)/mod --top-module asl_chg_mod \
	    $(CHG_MOD_RTL) $(CHG_SVA) dv/unit/chg/tb_chg_mod.cpp

$(CHG_BUILD)/wsel/Vasl_chg_wsel_tb: $(CHG_WSEL_RTL) $(CHG_SVA) $(CHG_WSEL_HARN) rtl/include/asl_defs.vh \
                                    dv/unit/chg/tb_chg_wsel.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(CHG_BUILD)/wsel --top-module asl_chg_wsel_tb \
	    $(CHG_WSEL_RTL) $(CHG_SVA) $(CHG_WSEL_HARN) dv/unit/chg/tb_chg_wsel.cpp

$(CHG_BUILD)/tables/Vasl_chg: $(CHG_RTL) $(CHG_LIB) $(CHG_SVA) dv/unit/chg/tb_chg.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(CHG_BUILD)/tables --top-module asl_chg \
	    $(CHG_LIB) $(CHG_RTL) $(CHG_SVA) dv/unit/chg/tb_chg.cpp

# ---------------------------------------------------------------- tests
.PHONY: test-chg_mod test-chg_wsel test-chg_tables

test-chg_mod: $(CHG_BUILD)/mod/Vasl_chg_mod
	@dv/scripts/run_test.sh $(BUILD)/results chg_mod 120 $< +verilator+rand+reset+2 +verilator+seed+11

test-chg_wsel: $(CHG_BUILD)/wsel/Vasl_chg_wsel_tb
	@dv/scripts/run_test.sh $(BUILD)/results chg_wsel 120 $< +verilator+rand+reset+2 +verilator+seed+12

test-chg_tables: $(CHG_BUILD)/tables/Vasl_chg
	@dv/scripts/run_test.sh $(BUILD)/results chg_tables 120 $< +verilator+rand+reset+2 +verilator+seed+13
