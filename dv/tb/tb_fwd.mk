# ============================================================================
# tb_fwd.mk : back-to-back packets of one flow in one lane
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,fwd_spacing,$(b),300,241)))
