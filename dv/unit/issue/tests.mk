$(eval $(call sim_test,issue,dv/unit/issue/tb.f,tb_issue,1))
$(eval $(call sim_test,issue_queue_kill,dv/unit/issue/tb_queue.f,tb_issue_queue,1))
