# ============================================================================
# tb_wedge.mk : weighted group edge-case tests
# ============================================================================

TB_SOURCES += $(abspath $(TB_DIR)/tb_wedge.cpp)
$(foreach b,$(BUILDS),$(BUILD)/tb/$(b)/Vasl_top): $(TB_DIR)/tb_wedge.cpp $(TB_DIR)/tb_wedge.mk

# name, build, time-out in seconds, seed
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,wedge_commit,$(b),120,503)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,wedge_flows,$(b),120,509)))
$(eval $(call TB_TEST,wedge_tie_writes,full,120,521))
$(eval $(call TB_TEST,wedge_tie_state,full,120,523))
$(eval $(call TB_TEST,wedge_lanes,full,120,541))
