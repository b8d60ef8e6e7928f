MMU_TB := dv/unit/mmu/tb.f

$(eval $(call sim_test,mmu,$(MMU_TB),tb_mmu,1))
$(eval $(call sim_test,mmu_seed2,$(MMU_TB),tb_mmu,2))
$(eval $(call sim_test,mmu_seed3,$(MMU_TB),tb_mmu,3))
$(eval $(call sim_test,mmu_random_start,$(MMU_TB),tb_mmu,4,$(call sim_random_start,4,dgf_mmu)))

# a second miss to a page being walked must wait for that walk
$(eval $(call sim_test,mmu_duplicate_walks,$(MMU_TB),tb_mmu,5,+duplicate_walks_fail))

# a request held through the last reset cycle must not be taken before reset ends
$(eval $(call sim_test,mmu_request_in_reset,$(MMU_TB),tb_mmu,6,+request_in_reset))

# sfence.vma over two slow walks, one of them waiting for the PTE port, then
# the same pages again
$(eval $(call sim_test,mmu_fence_slow_walks,$(MMU_TB),tb_mmu,7,+fence_over_slow_walks))
