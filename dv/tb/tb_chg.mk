# ============================================================================
# tb_chg.mk : member table reads under group commits
# ============================================================================

# The test file joins the testbench sources, so every binary built from
# them depends on it.
TB_SOURCES += $(abspath $(TB_DIR)/tb_chg.cpp)
$(foreach b,$(BUILDS),$(BUILD)/tb/$(b)/Vasl_top): $(TB_DIR)/tb_chg.cpp $(TB_DIR)/tb_chg.mk

# name, build, time-out in seconds, seed
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,chg_words,$(b),600,251)))
