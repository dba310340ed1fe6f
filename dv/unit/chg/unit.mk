# ============================================================================
# unit.mk : group table unit tests
# ============================================================================

CHG_BUILD := $(BUILD)/chg
CHG_RTL   := $(shell cat rtl/units/asl_chg.f)
CHG_LIB   := rtl/lib/asl_ram_sp.v rtl/lib/asl_cg.v
CHG_SVA   := dv/sva/asl_chg_sva.sv

UNIT_TESTS += test-chg_mod test-chg_kth test-chg_tables

# ---------------------------------------------------------------- builds
$(CHG_BUILD)/mod/Vasl_chg_mod: rtl/units/asl_chg_mod.v $(CHG_SVA) dv/unit/chg/tb_chg_mod.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(CHG_BUILD)/mod --top-module asl_chg_mod \
	    rtl/units/asl_chg_mod.v $(CHG_SVA) dv/unit/chg/tb_chg_mod.cpp

$(CHG_BUILD)/kth/Vasl_chg_kth: rtl/units/asl_chg_kth.v $(CHG_SVA) dv/unit/chg/tb_chg_kth.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(CHG_BUILD)/kth --top-module asl_chg_kth \
	    rtl/units/asl_chg_kth.v $(CHG_SVA) dv/unit/chg/tb_chg_kth.cpp

$(CHG_BUILD)/tables/Vasl_chg: $(CHG_RTL) $(CHG_LIB) $(CHG_SVA) dv/unit/chg/tb_chg.cpp
	$(VERILATOR) $(VFLAGS) --Mdir $(CHG_BUILD)/tables --top-module asl_chg \
	    $(CHG_LIB) $(CHG_RTL) $(CHG_SVA) dv/unit/chg/tb_chg.cpp

# ---------------------------------------------------------------- tests
.PHONY: test-chg_mod test-chg_kth test-chg_tables

test-chg_mod: $(CHG_BUILD)/mod/Vasl_chg_mod
	@dv/scripts/run_test.sh $(BUILD)/results chg_mod 60 $< +verilator+rand+reset+2 +verilator+seed+11

test-chg_kth: $(CHG_BUILD)/kth/Vasl_chg_kth
	@dv/scripts/run_test.sh $(BUILD)/results chg_kth 60 $< +verilator+rand+reset+2 +verilator+seed+12

test-chg_tables: $(CHG_BUILD)/tables/Vasl_chg
	@dv/scripts/run_test.sh $(BUILD)/results chg_tables 120 $< +verilator+rand+reset+2 +verilator+seed+13
