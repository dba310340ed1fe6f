# ============================================================================
# tb_chg.mk : member table reads under group commits
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,chg_words,$(b),600,251)))
