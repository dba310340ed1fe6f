# ============================================================================
# tb_fabric.mk : fabric-model top-level tests, the T2 and T2W figures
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
