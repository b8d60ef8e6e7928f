rtl/pkg/dgf_pkg.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1p_macro.sv
rtl/common/dgf_ram_1r1w_macro.sv
rtl/common/dgf_ram_1p.sv
rtl/common/dgf_ram_1r1w.sv
rtl/common/dgf_clock_gate.sv
rtl/common/dgf_sync.sv
rtl/common/dgf_fifo.sv
rtl/common/dgf_srt_digit.sv
rtl/if/dgf_axi_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_buserr_if.sv
rtl/if/dgf_commit_if.sv
rtl/if/dgf_complete_if.sv
rtl/if/dgf_csr_access_if.sv
rtl/if/dgf_csr_if.sv
rtl/if/dgf_dcache_if.sv
rtl/if/dgf_dispatch_if.sv
rtl/if/dgf_event_if.sv
rtl/if/dgf_exec_if.sv
rtl/if/dgf_fence_if.sv
rtl/if/dgf_flush_if.sv
rtl/if/dgf_ftq_if.sv
rtl/if/dgf_lsq_alloc_if.sv
rtl/if/dgf_macro_if.sv
rtl/if/dgf_mem_if.sv
rtl/if/dgf_packet_if.sv
rtl/if/dgf_predict_if.sv
rtl/if/dgf_ptw_if.sv
rtl/if/dgf_ready_if.sv
rtl/if/dgf_renamed_if.sv
rtl/if/dgf_retire_if.sv
rtl/if/dgf_rob_alloc_if.sv
rtl/if/dgf_tlb_if.sv
rtl/if/dgf_trace_if.sv
rtl/if/dgf_wakeup_if.sv
rtl/if/dgf_wb_if.sv
rtl/fetch/dgf_fetch_pkg.sv
rtl/icache/dgf_icache_pkg.sv
rtl/decode/dgf_decode_pkg.sv
rtl/rename/dgf_rename_pkg.sv
rtl/issue/dgf_issue_pkg.sv
rtl/fpu/dgf_fpu_pkg.sv
rtl/lsu/dgf_lsu_pkg.sv
rtl/dcache/dgf_dcache_pkg.sv
rtl/mmu/dgf_mmu_pkg.sv
rtl/l2/dgf_l2_pkg.sv
rtl/rob/dgf_rob_pkg.sv
rtl/fetch/dgf_fetch.sv
rtl/fetch/dgf_fetch_arrays.sv
rtl/fetch/dgf_fetch_filter.sv
rtl/fetch/dgf_fetch_ras.sv
rtl/fetch/dgf_fetch_records.sv
rtl/fetch/dgf_fetch_train.sv
rtl/fetch/dgf_fetch_ubtb.sv
rtl/fetch/dgf_fetch_ftq.sv
rtl/fetch/dgf_fetch_update.sv
rtl/fetch/dgf_fetch_resolve.sv
rtl/icache/dgf_icache.sv
rtl/icache/dgf_icache_refill.sv
rtl/decode/dgf_decode.sv
rtl/decode/dgf_decode_align.sv
rtl/decode/dgf_decode_insn.sv
rtl/decode/dgf_decode_rvc.sv
rtl/rename/dgf_rename.sv
rtl/rename/dgf_rename_checkpoint.sv
rtl/rename/dgf_rename_freelist.sv
rtl/rename/dgf_rename_group.sv
rtl/rename/dgf_rename_map.sv
rtl/rename/dgf_rename_output.sv
rtl/rename/dgf_rename_scoreboard.sv
rtl/dispatch/dgf_dispatch.sv
rtl/issue/dgf_issue.sv
rtl/issue/dgf_issue_ports.sv
rtl/issue/dgf_issue_queue.sv
rtl/issue/dgf_issue_read.sv
rtl/issue/dgf_issue_regfile.sv
rtl/issue/dgf_issue_slots.sv
rtl/intex/dgf_intex.sv
rtl/intex/dgf_intex_adder.sv
rtl/intex/dgf_intex_prefix_adder.sv
rtl/intex/dgf_intex_compare.sv
rtl/intex/dgf_intex_alu.sv
rtl/intex/dgf_intex_branch.sv
rtl/intex/dgf_intex_div.sv
rtl/intex/dgf_intex_mul.sv
rtl/fpu/dgf_fpu.sv
rtl/fpu/dgf_fpu_div.sv
rtl/fpu/dgf_fpu_fma.sv
rtl/fpu/dgf_fpu_fp1.sv
rtl/fpu/dgf_fpu_round.sv
rtl/fpu/dgf_fpu_csa_tree.sv
rtl/fpu/dgf_fpu_adder.sv
rtl/lsu/dgf_lsu.sv
rtl/lsu/dgf_lsu_storeset.sv
rtl/lsu/dgf_lsu_load.sv
rtl/lsu/dgf_lsu_head.sv
rtl/lsu/dgf_lsu_sta.sv
rtl/lsu/dgf_lsu_lq.sv
rtl/lsu/dgf_lsu_sq.sv
rtl/lsu/dgf_lsu_forward.sv
rtl/lsu/dgf_lsu_drain.sv
rtl/dcache/dgf_dcache.sv
rtl/dcache/dgf_dcache_amo.sv
rtl/dcache/dgf_dcache_drain.sv
rtl/dcache/dgf_dcache_head.sv
rtl/dcache/dgf_dcache_load.sv
rtl/dcache/dgf_dcache_lookup.sv
rtl/dcache/dgf_dcache_miss.sv
rtl/dcache/dgf_dcache_pipe.sv
rtl/dcache/dgf_dcache_prefetch.sv
rtl/dcache/dgf_dcache_request.sv
rtl/dcache/dgf_dcache_tag_port.sv
rtl/dcache/dgf_dcache_victim.sv
rtl/dcache/dgf_dcache_writeback.sv
rtl/mmu/dgf_mmu.sv
rtl/mmu/dgf_mmu_pmp_check.sv
rtl/mmu/dgf_mmu_pmp_rules.sv
rtl/mmu/dgf_mmu_walker.sv
rtl/mmu/dgf_mmu_l2tlb.sv
rtl/mmu/dgf_mmu_walk_cache.sv
rtl/mmu/dgf_tlb.sv
rtl/l2/dgf_l2.sv
rtl/l2/dgf_l2_writer.sv
rtl/l2/dgf_l2_fill.sv
rtl/l2/dgf_l2_reader.sv
rtl/l2/dgf_l2_mshr.sv
rtl/l2/dgf_l2_banks.sv
rtl/l2/dgf_l2_respond.sv
rtl/l2/dgf_l2_pipe.sv
rtl/rob/dgf_rob.sv
rtl/rob/dgf_rob_array.sv
rtl/rob/dgf_rob_commit.sv
rtl/rob/dgf_rob_counters.sv
rtl/rob/dgf_rob_csr.sv
rtl/core/dgf_core.sv
