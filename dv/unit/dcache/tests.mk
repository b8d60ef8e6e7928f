DCACHE_TB := dv/unit/dcache/tb.f

$(eval $(call sim_test,dcache,$(DCACHE_TB),tb_dcache,1))
$(eval $(call sim_test,dcache_seed2,$(DCACHE_TB),tb_dcache,2))
$(eval $(call sim_test,dcache_random_start,$(DCACHE_TB),tb_dcache,3,$(call sim_random_start,3,dgf_dcache)))
