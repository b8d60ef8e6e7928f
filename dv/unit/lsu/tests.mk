$(eval $(call sim_test,lsu,dv/unit/lsu/tb.f,tb_lsu,1))
$(eval $(call sim_test,lsu_order,dv/unit/lsu/tb.f,tb_lsu,2,+only=6))
$(eval $(call sim_test,lsu_misaligned,dv/unit/lsu/tb.f,tb_lsu,3,+only=7))
$(eval $(call sim_test,lsu_split_pipe,dv/unit/lsu/tb.f,tb_lsu,4,+only=8))
