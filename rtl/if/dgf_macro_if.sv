// decode to rename: up to four macro-ops, taken as a group
interface dgf_macro_if;
  import dgf_pkg::*;

  logic      [DECODE_WIDTH-1:0] valid;
  logic                         ready;
  macro_op_t [DECODE_WIDTH-1:0] op;
  // a group is held for a free branch record
  logic                         record_wait;

  modport source(
      output valid,
      output op,
      output record_wait,
      input ready
  );
  modport sink(
      input valid,
      input op,
      input record_wait,
      output ready
  );
endinterface
