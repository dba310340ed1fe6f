# ============================================================================
# tb_review.mk : top-level tests of the later design review findings
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,$(BUILDS),$(eval $(call TB_TEST,commit_elephant,$(b),200,137)))
$(eval $(call TB_TEST,scrub_saturate,full,300,139))
