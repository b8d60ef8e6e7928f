// an l1 tlb to the mmu: miss requests, fills and flushes
// a fault response fills nothing; the requester takes the fault only if
// its instruction commits
interface dgf_tlb_if;
  import dgf_pkg::*;

  logic                   req_valid;
  logic                   req_ready;
  // miss register of the requesting tlb, returned with the answer
  logic                   req_id;
  logic       [VPN_W-1:0] req_vpn;
  access_e                req_access;
  // a store at the rob head whose page has d clear: set d, then refill
  logic                   req_dirty;
  // walk and read the leaf pte even where the l2 tlb holds the page
  logic                   req_reread;
  // effective privilege of the access, which picks the regime and the pmp rules
  priv_e                  req_priv;

  logic                   resp_valid;
  logic                   resp_id;
  logic       [VPN_W-1:0] resp_vpn;
  access_e                resp_access;
  tlb_entry_t             resp_entry;
  logic                   resp_page_fault;
  logic                   resp_access_fault;

  logic                   flush_all;
  logic                   flush_vpn_valid;
  logic       [VPN_W-1:0] flush_vpn;

  modport tlb(
      output req_valid,
      input req_ready,
      output req_id,
      output req_vpn,
      output req_access,
      output req_dirty,
      output req_reread,
      output req_priv,
      input resp_valid,
      input resp_id,
      input resp_vpn,
      input resp_access,
      input resp_entry,
      input resp_page_fault,
      input resp_access_fault,
      input flush_all,
      input flush_vpn_valid,
      input flush_vpn
  );
  modport mmu(
      input req_valid,
      output req_ready,
      input req_id,
      input req_vpn,
      input req_access,
      input req_dirty,
      input req_reread,
      input req_priv,
      output resp_valid,
      output resp_id,
      output resp_vpn,
      output resp_access,
      output resp_entry,
      output resp_page_fault,
      output resp_access_fault,
      output flush_all,
      output flush_vpn_valid,
      output flush_vpn
  );
endinterface
