TLB_TB := dv/unit/tlb/tb.f

$(eval $(call sim_test,tlb,$(TLB_TB),tb_tlb,1))

# two faulting misses out at once, and the answer kept for the oldest access
$(eval $(call sim_test,tlb_progress,$(TLB_TB),tb_tlb_progress,1))
