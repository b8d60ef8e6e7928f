// lsu to d-cache: the load pipe, the store drain and the head port
// load: index in AG (cycle a), physical tag or kill in DC1 (a+1), hit, miss
// or nack in DC2 (a+2), data in DC3 (a+3). a miss names the mshr whose
// refill the load waits for; a nack is retried by the lsu.
interface dgf_dcache_if;
  import dgf_pkg::*;

  logic                                load_valid;
  logic      [      PAGE_OFFSET_W-1:0] load_index;
  logic      [           LQ_IDX_W-1:0] load_id;
  logic      [                    7:0] load_pc_hash;
  logic      [PADDR_W-1:PAGE_OFFSET_W] load_ptag;
  logic                                load_kill;
  logic                                load_hit;
  logic                                load_miss;
  logic                                load_nack;
  logic      [          DC_MSHR_W-1:0] load_mshr;
  xlen_t                               load_data;

  // a refill has landed; loads waiting on mshr may replay
  logic                                refill_valid;
  logic      [          DC_MSHR_W-1:0] refill_mshr;
  logic                                refill_error;

  // store drain, in order after commit; done may return out of order
  logic                                store_valid;
  logic                                store_ready;
  logic      [            PADDR_W-1:3] store_paddr;
  xlen_t                               store_data;
  logic      [                    7:0] store_mask;
  logic                                store_uncached;
  logic      [           SQ_IDX_W-1:0] store_id;
  logic                                store_done;
  logic      [           SQ_IDX_W-1:0] store_done_id;

  // amo, lr, sc and i/o loads at the rob head
  logic                                head_valid;
  logic                                head_ready;
  logic                                head_io_load;
  amo_op_e                             head_amo;
  logic                                head_word;
  paddr_t                              head_paddr;
  mem_size_e                           head_size;
  xlen_t                               head_data;
  logic                                head_resp_valid;
  // right-aligned for lr, amo, sc and i/o loads
  xlen_t                               head_resp_data;
  logic                                head_resp_error;
  logic                                head_resp_sc_fail;
  logic                                clear_reservation;

  modport lsu(
      output load_valid,
      output load_index,
      output load_id,
      output load_pc_hash,
      output load_ptag,
      output load_kill,
      input load_hit,
      input load_miss,
      input load_nack,
      input load_mshr,
      input load_data,
      input refill_valid,
      input refill_mshr,
      input refill_error,
      output store_valid,
      input store_ready,
      output store_paddr,
      output store_data,
      output store_mask,
      output store_uncached,
      output store_id,
      input store_done,
      input store_done_id,
      output head_valid,
      input head_ready,
      output head_io_load,
      output head_amo,
      output head_word,
      output head_paddr,
      output head_size,
      output head_data,
      input head_resp_valid,
      input head_resp_data,
      input head_resp_error,
      input head_resp_sc_fail,
      output clear_reservation
  );
  modport dcache(
      input load_valid,
      input load_index,
      input load_id,
      input load_pc_hash,
      input load_ptag,
      input load_kill,
      output load_hit,
      output load_miss,
      output load_nack,
      output load_mshr,
      output load_data,
      output refill_valid,
      output refill_mshr,
      output refill_error,
      input store_valid,
      output store_ready,
      input store_paddr,
      input store_data,
      input store_mask,
      input store_uncached,
      input store_id,
      output store_done,
      output store_done_id,
      input head_valid,
      output head_ready,
      input head_io_load,
      input head_amo,
      input head_word,
      input head_paddr,
      input head_size,
      input head_data,
      output head_resp_valid,
      output head_resp_data,
      output head_resp_error,
      output head_resp_sc_fail,
      input clear_reservation
  );
endinterface
