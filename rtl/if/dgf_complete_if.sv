// completion of a micro-op to the rob
interface dgf_complete_if;
  import dgf_pkg::*;

  logic            valid;
  rob_id_t         rob;
  uop_part_e       part;
  exc_t            exc;
  // faulting address or the value for xtval
  xlen_t           tval;
  logic      [4:0] fflags;
  // a load that must flush and refetch when it reaches the head
  logic            replay;
  // a control-flow macro-op's outcome, for the commit monitor and training
  logic            taken;

  modport source(
      output valid,
      output rob,
      output part,
      output exc,
      output tval,
      output fflags,
      output replay,
      output taken
  );
  modport rob_side(
      input valid,
      input rob,
      input part,
      input exc,
      input tval,
      input fflags,
      input replay,
      input taken
  );
endinterface
