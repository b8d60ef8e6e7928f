// work at the rob head: fences, sfence.vma, fence.i and side effects
interface dgf_fence_if;
  import dgf_pkg::*;

  // lsu state seen by commit
  // no committed store is left to drain
  logic               sq_empty;
  logic               side_effect_pending;

  // fence.i: write back dirty d-cache lines, then invalidate the i-cache; each request stays
  // up until its done and may drop any number of cycles later
  logic               dcache_clean_request;
  logic               dcache_clean_done;
  logic               icache_invalidate_request;
  logic               icache_invalidate_done;

  // sfence.vma with the rs1 and rs2 values
  logic               sfence_request;
  logic               sfence_vaddr_valid;
  logic [VADDR_W-1:0] sfence_vaddr;
  logic               sfence_asid_valid;
  logic [       15:0] sfence_asid;
  logic               sfence_done;

  // reservation cleared by a trap or an interrupt
  logic               clear_reservation;

  modport rob(
      input sq_empty,
      input side_effect_pending,
      output dcache_clean_request,
      input dcache_clean_done,
      output icache_invalidate_request,
      input icache_invalidate_done,
      output sfence_request,
      output sfence_vaddr_valid,
      output sfence_vaddr,
      output sfence_asid_valid,
      output sfence_asid,
      input sfence_done,
      output clear_reservation
  );
  modport lsu(output sq_empty, output side_effect_pending, input clear_reservation);
  modport dcache(input dcache_clean_request, output dcache_clean_done);
  modport icache(input icache_invalidate_request, output icache_invalidate_done);
  modport fetch(
      input icache_invalidate_request,
      input icache_invalidate_done,
      input sfence_request
  );
  modport mmu(
      input sfence_request,
      input sfence_vaddr_valid,
      input sfence_vaddr,
      input sfence_asid_valid,
      input sfence_asid,
      output sfence_done
  );
endinterface
