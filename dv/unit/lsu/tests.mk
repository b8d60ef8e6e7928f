$(eval $(call sim_test,lsu,dv/unit/lsu/tb.f,tb_lsu,1))
$(eval $(call sim_test,lsu_order,dv/unit/lsu/tb.f,tb_lsu,2,+only=6))
