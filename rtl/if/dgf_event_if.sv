// performance events, one-cycle pulses counted by the hpm counters
interface dgf_event_if;
  import dgf_pkg::*;

  logic icache_miss;
  logic itlb_miss;
  logic dcache_miss;
  logic dtlb_miss;
  logic l2_miss;
  logic load_replay;
  logic dispatch_stall;
  logic fetch_stall;

  // front end
  logic indirect_hit;
  logic indirect_jump;
  logic return_hit;
  logic return_jump;
  logic filter_gated;
  logic redirect_stall;
  logic ubtb_redirect;
  logic ubtb_override;

  // memory ordering
  logic order_violation;
  logic store_set_wait;
  logic store_data_wait;

  // translation
  logic l2tlb_miss;
  logic walk;
  logic walk_cache_hit;

  // prefetcher
  logic prefetch_near;
  logic prefetch_far;
  logic prefetch_useful;
  logic prefetch_late;

  // dispatch stalls by cause
  logic rob_full;
  logic lsq_full;

  // dispatch slots by class, each zero to four a cycle
  logic [SLOT_CLASSES-1:0][2:0] slots;

  modport fetch(
      output fetch_stall,
      output indirect_hit,
      output indirect_jump,
      output return_hit,
      output return_jump,
      output filter_gated,
      output redirect_stall,
      output ubtb_redirect,
      output ubtb_override
  );
  modport icache(output icache_miss, output itlb_miss);
  modport dcache(
      output dcache_miss,
      output prefetch_near,
      output prefetch_far,
      output prefetch_useful,
      output prefetch_late
  );
  modport lsu(
      output dtlb_miss,
      output load_replay,
      output order_violation,
      output store_set_wait,
      output store_data_wait
  );
  modport mmu(output l2tlb_miss, output walk, output walk_cache_hit);
  modport l2(output l2_miss);
  modport dispatch(
      output dispatch_stall,
      output rob_full,
      output lsq_full,
      output slots
  );
  modport rob(
      input icache_miss,
      input itlb_miss,
      input dcache_miss,
      input dtlb_miss,
      input l2_miss,
      input load_replay,
      input dispatch_stall,
      input fetch_stall,
      input indirect_hit,
      input indirect_jump,
      input return_hit,
      input return_jump,
      input filter_gated,
      input redirect_stall,
      input order_violation,
      input store_set_wait,
      input store_data_wait,
      input l2tlb_miss,
      input walk,
      input walk_cache_hit,
      input prefetch_near,
      input prefetch_far,
      input prefetch_useful,
      input prefetch_late,
      input rob_full,
      input lsq_full,
      input ubtb_redirect,
      input ubtb_override,
      input slots
  );
endinterface
