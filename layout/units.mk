# Units over 40,000 cells are laid out by their parts. A part names its top in PNR_TOP_<name> and
# its file list in PNR_LIST_<name>; parameters of any unit go in PNR_PARAMS_<name>.
PNR_UNITS := dgf_fetch dgf_icache dgf_decode dgf_rename dgf_dispatch dgf_intex dgf_fpu \
  dgf_dcache dgf_mmu dgf_l2 dgf_rob

# the L2 at 128 KiB
PNR_PARAMS_dgf_l2 := SETS=256

# dgf_issue: its eight issue queues, the read ports, the write-slot logic and the two register
# files, the integer one at 64 of its 144 registers. The queues follow the parameters that
# dgf_issue gives them (pipe, depth, selects, integer bypass ports).
ISSUE_PARTS := dgf_issue_ports dgf_issue_slots dgf_issue_regfile_int dgf_issue_regfile_fp

define issue_queue
ISSUE_PARTS += dgf_issue_queue_$(1)
PNR_TOP_dgf_issue_queue_$(1) := dgf_issue_queue
PNR_PARAMS_dgf_issue_queue_$(1) := PIPE=$(2) DEPTH=$(3) SELECTS=$(4) INT_EX_PORTS=$(5)
endef
$(eval $(call issue_queue,alu0,0,8,1,31))
$(eval $(call issue_queue,alu1,1,8,1,31))
$(eval $(call issue_queue,alubr,2,8,1,31))
$(eval $(call issue_queue,muldiv,3,8,1,31))
$(eval $(call issue_queue,ld,4,8,1,31))
$(eval $(call issue_queue,st,5,10,2,31))
$(eval $(call issue_queue,fp0,6,8,1,0))
$(eval $(call issue_queue,fp1,7,8,1,0))

PNR_TOP_dgf_issue_regfile_int := dgf_issue_regfile
PNR_PARAMS_dgf_issue_regfile_int := REGS=64
PNR_TOP_dgf_issue_regfile_fp := dgf_issue_regfile
PNR_PARAMS_dgf_issue_regfile_fp := REGS=96 READS=6 WRITES=3 ZERO_REG=0
$(foreach part,$(ISSUE_PARTS),$(eval PNR_LIST_$(part) := rtl/dgf_issue.f))

# dgf_lsu: the load and store queues, the store-set predictor, the load pipe and the DTLB
LSU_PARTS := dgf_lsu_lq dgf_lsu_sq dgf_lsu_storeset dgf_lsu_load dgf_lsu_dtlb
PNR_TOP_dgf_lsu_dtlb := dgf_tlb
PNR_PARAMS_dgf_lsu_dtlb := ENTRIES=32 PORTS=2 MISSES=2
$(foreach part,$(LSU_PARTS),$(eval PNR_LIST_$(part) := rtl/dgf_lsu.f))

PNR_UNITS += $(ISSUE_PARTS) $(LSU_PARTS)
