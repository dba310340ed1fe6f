# ============================================================================
# tb_sweep.mk : flowlet sweeper clear and overrun tests
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,sweep,$(b),600,239)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,sweep_restart,$(b),300,241)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,sweep_parity,$(b),200,251)))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,sweep_gap,$(b),200,263)))
