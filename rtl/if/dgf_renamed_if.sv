// rename to dispatch: up to four renamed macro-ops; dispatch takes a prefix
interface dgf_renamed_if;
  import dgf_pkg::*;

  logic        [RENAME_WIDTH-1:0] valid;
  renamed_op_t [RENAME_WIDTH-1:0] op;
  steer_t      [RENAME_WIDTH-1:0] steer;
  // number of leading valid macro-ops taken this cycle
  logic        [             2:0] taken;
  // class of the slots that the group leaves empty
  slot_class_e                  gap;

  modport source(
      output valid,
      output op,
      output steer,
      output gap,
      input taken
  );
  modport sink(
      input valid,
      input op,
      input steer,
      input gap,
      output taken
  );
endinterface
