ICACHE_TB := dv/unit/icache/tb.f

$(eval $(call sim_test,icache,$(ICACHE_TB),tb_icache,1))
$(eval $(call sim_test,icache_seed2,$(ICACHE_TB),tb_icache,2))
$(eval $(call sim_test,icache_random_start,$(ICACHE_TB),tb_icache,3,$(call sim_random_start,3,dgf_icache)))
