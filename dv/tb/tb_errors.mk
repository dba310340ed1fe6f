# ============================================================================
# tb_errors.mk : injected storage errors and interrupt tests
# ============================================================================

# name, build, time-out in seconds, seed
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,flt_parity,$(b),120,113)))
$(eval $(call TB_TEST,ctb_parity,full,120,127))
$(foreach b,full hash_flowlet,$(eval $(call TB_TEST,irq,$(b),120,131)))
$(eval $(call TB_TEST,tol_parity,full,120,163))
