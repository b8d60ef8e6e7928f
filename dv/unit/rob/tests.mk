ROB_TB := dv/unit/rob/tb.f

$(eval $(call sim_test,rob,$(ROB_TB),tb_rob,1))
$(eval $(call sim_test,rob_seed2,$(ROB_TB),tb_rob,2))
$(eval $(call sim_test,rob_random_start,$(ROB_TB),tb_rob,3,$(call sim_random_start,3,dgf_rob)))
