L2_TB := dv/unit/l2/tb.f
L2_MACRO_TB := dv/unit/l2/tb_macros.f

$(eval $(call sim_test,l2,$(L2_TB),tb_l2,1))
$(eval $(call sim_test,l2_seed2,$(L2_TB),tb_l2,2))
$(eval $(call sim_test,l2_random_start,$(L2_TB),tb_l2,3,$(call sim_random_start,3,dgf_l2)))

# full size on the PDK's macro models, with traffic in sets that reach every row of macros. the
# models refuse an unknown chip enable, which every enable is before the first reset edge, so
# this run starts from a random state as silicon does
$(eval $(call sim_test,l2_macros,$(L2_MACRO_TB),tb_l2,4,\
  $(call sim_parameter,SETS=1024) $(call sim_parameter,TRAFFIC_SETS=8) \
  $(call sim_random_start,4,dgf_l2)))

# back-to-back line misses from both ports at 40 cycles of memory latency, reads alone and then
# mixed with write-backs; each phase must reach its bound in bytes a cycle on AXI
$(eval $(call sim_test,l2_bandwidth,$(L2_TB),tb_l2,5,+bandwidth +mem_latency=40 +read_bound=13.5 \
  +mixed_bound=14.0))

# the same runs against the specified 15.5 bytes a cycle
$(eval $(call sim_test,l2_bandwidth_target,$(L2_TB),tb_l2,5,+bandwidth +mem_latency=40 \
  +read_bound=15.5 +mixed_bound=15.5))
