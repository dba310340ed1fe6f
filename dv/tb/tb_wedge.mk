# ============================================================================
# tb_wedge.mk : weighted group edge-case tests
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,wedge_commit,$(b),120,503)))
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,wedge_flows,$(b),120,509)))
$(eval $(call TB_TEST,wedge_tie_writes,full,120,521))
$(eval $(call TB_TEST,wedge_tie_state,full,120,523))
$(eval $(call TB_TEST,wedge_lanes,full,120,541))
$(eval $(call TB_TEST,wedge_cong,full,120,547))
