// dispatch to lsu: in-order load and store queue allocation
interface dgf_lsq_alloc_if;
  import dgf_pkg::*;

  logic        [RENAME_WIDTH-1:0] ld_valid;
  logic        [RENAME_WIDTH-1:0] st_valid;
  renamed_op_t [RENAME_WIDTH-1:0] op;
  rob_id_t     [RENAME_WIDTH-1:0] rob;

  // the ids the next allocations take, and free entries (registered)
  lq_id_t      [RENAME_WIDTH-1:0] next_lq;
  sq_id_t      [RENAME_WIDTH-1:0] next_sq;
  logic        [      LQ_IDX_W:0] lq_free;
  logic        [      SQ_IDX_W:0] sq_free;

  modport dispatch(
      output ld_valid,
      output st_valid,
      output op,
      output rob,
      input next_lq,
      input next_sq,
      input lq_free,
      input sq_free
  );
  modport lsu(
      input ld_valid,
      input st_valid,
      input op,
      input rob,
      output next_lq,
      output next_sq,
      output lq_free,
      output sq_free
  );
endinterface
