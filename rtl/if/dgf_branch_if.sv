// branch resolution from alu-br in WB, broadcast to every unit
// kill: every micro-op whose brmask has tag is squashed.
// otherwise tag is cleared from every brmask and its checkpoint freed.
interface dgf_branch_if;
  import dgf_pkg::*;

  logic     valid;
  brtag_t   tag;
  logic     mispredict;
  vaddr_t   redirect_pc;
  rob_id_t  rob;
  lq_id_t   lq;
  sq_id_t   sq;

  // outcome for the branch record
  logic     record_valid;
  brq_idx_t record;
  logic     taken;
  vaddr_t   target;

  modport source(
      output valid,
      output tag,
      output mispredict,
      output redirect_pc,
      output rob,
      output lq,
      output sq,
      output record_valid,
      output record,
      output taken,
      output target
  );
  modport sink(
      input valid,
      input tag,
      input mispredict,
      input redirect_pc,
      input rob,
      input lq,
      input sq,
      input record_valid,
      input record,
      input taken,
      input target
  );
endinterface
