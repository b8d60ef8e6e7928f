bind dgf_tlb dgf_tlb_chk #(
    .PORTS(PORTS)
) tlb_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .lookup_valid   (lookup_valid),
    .hit            (hit),
    .page_fault     (page_fault),
    .access_fault   (access_fault),
    .dirty_needed   (dirty_needed),
    .req_valid      (mmu.req_valid),
    .req_ready      (mmu.req_ready),
    .req_vpn        (mmu.req_vpn),
    .req_access     (mmu.req_access),
    .req_dirty      (mmu.req_dirty),
    .req_priv       (mmu.req_priv),
    .resp_valid     (mmu.resp_valid),
    .flush_all      (mmu.flush_all),
    .flush_vpn_valid(mmu.flush_vpn_valid)
);
