// decode to rename: up to four macro-ops, taken as a group
interface dgf_macro_if;
  import dgf_pkg::*;

  logic      [DECODE_WIDTH-1:0] valid;
  logic                         ready;
  macro_op_t [DECODE_WIDTH-1:0] op;

  modport source(output valid, output op, input ready);
  modport sink(input valid, input op, output ready);
endinterface
