L2_TB := dv/unit/l2/tb.f

$(eval $(call sim_test,l2,$(L2_TB),tb_l2,1))
$(eval $(call sim_test,l2_seed2,$(L2_TB),tb_l2,2))
$(eval $(call sim_test,l2_random_start,$(L2_TB),tb_l2,3,$(call sim_random_start,3,dgf_l2)))
