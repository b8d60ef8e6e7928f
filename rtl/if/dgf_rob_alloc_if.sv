// dispatch to rob: in-order allocation of up to four macro-ops
interface dgf_rob_alloc_if;
  import dgf_pkg::*;

  logic        [RENAME_WIDTH-1:0] valid;
  renamed_op_t [RENAME_WIDTH-1:0] op;
  // lsq entries of each macro-op, for release at commit
  lq_id_t      [RENAME_WIDTH-1:0] lq;
  sq_id_t      [RENAME_WIDTH-1:0] sq;
  // completed at dispatch: zero idioms, nops, faulting macro-ops
  logic        [RENAME_WIDTH-1:0] complete;

  // the ids the next allocations take, and free entries (registered)
  rob_id_t     [RENAME_WIDTH-1:0] next_id;
  logic        [     ROB_IDX_W:0] free;

  modport dispatch(
      output valid,
      output op,
      output lq,
      output sq,
      output complete,
      input next_id,
      input free
  );
  modport rob(
      input valid,
      input op,
      input lq,
      input sq,
      input complete,
      output next_id,
      output free
  );
endinterface
