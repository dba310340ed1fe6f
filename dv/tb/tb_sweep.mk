# ============================================================================
# tb_sweep.mk : flowlet sweeper clear and overrun tests
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,sweep,$(b),600,239)))
