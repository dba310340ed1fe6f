# ============================================================================
# tb_fabric.mk : fabric-model top-level tests, the T2, T2W and T5 figures
# ============================================================================

# name, build, time-out in seconds, seed
# T2 in the full build, and the same traffic and seed in the hash-only build
$(eval $(call TB_TEST,t2,full,900,107))
$(eval $(call TB_TEST,t2,hash_only,900,107))
# the 40% uplink with SPEED rounded up to 400G, printed as a variant
$(eval $(call TB_TEST,t2_speed400,full,900,107))
# T2W, the weighted 100G to 800G group, in both builds on one seed
$(eval $(call TB_TEST,t2w,full,900,113))
$(eval $(call TB_TEST,t2w,hash_only,900,113))
# T5 with the adaptive gap, and the same traffic and seed at a fixed gap of
# 2 us and of 200 us, printed as variants
$(eval $(call TB_TEST,t5,full,900,131))
$(eval $(call TB_TEST,t5_gap2,full,900,131))
$(eval $(call TB_TEST,t5_gap200,full,900,131))
