COMMON_TB := dv/unit/common/tb.f
COMMON_MACRO_TB := dv/unit/common/tb_macros.f

$(eval $(call sim_test,common_fifo,$(COMMON_TB),tb_dgf_fifo,1))
$(eval $(call sim_test,common_fifo_depth1,$(COMMON_TB),tb_dgf_fifo,2,$(call sim_parameter,DEPTH=1)))
$(eval $(call sim_test,common_fifo_random_start,$(COMMON_TB),tb_dgf_fifo,3,\
  $(call sim_parameter,DEPTH=8) $(call sim_random_start,3,dgf_fifo)))
$(eval $(call sim_test,common_sync,$(COMMON_TB),tb_dgf_sync,1))
$(eval $(call sim_test,common_ram,$(COMMON_TB),tb_dgf_ram,1))
$(eval $(call sim_test,common_ram_macros,$(COMMON_MACRO_TB),tb_dgf_ram,2,\
  $(call sim_parameter,SINGLE_DEPTH=1000) $(call sim_parameter,SINGLE_WIDTH=70) \
  $(call sim_parameter,DUAL_DEPTH=256) $(call sim_parameter,DUAL_WIDTH=100)))
$(eval $(call sim_test,common_ram_macros_wide,$(COMMON_MACRO_TB),tb_dgf_ram,3,\
  $(call sim_parameter,SINGLE_DEPTH=2048) $(call sim_parameter,SINGLE_WIDTH=128) \
  $(call sim_parameter,DUAL_DEPTH=128) $(call sim_parameter,DUAL_WIDTH=64)))
