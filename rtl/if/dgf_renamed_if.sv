// rename to dispatch: up to four renamed macro-ops; dispatch takes a prefix
interface dgf_renamed_if;
  import dgf_pkg::*;

  logic        [RENAME_WIDTH-1:0] valid;
  renamed_op_t [RENAME_WIDTH-1:0] op;
  // number of leading valid macro-ops taken this cycle
  logic        [             2:0] taken;

  modport source(output valid, output op, input taken);
  modport sink(input valid, input op, output taken);
endinterface
