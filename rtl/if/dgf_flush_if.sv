// flush from commit: a trap, an xret, a csr write, fence.i or a replayed load
// every uncommitted micro-op is squashed; fetch restarts at pc
interface dgf_flush_if;
  import dgf_pkg::*;

  logic   valid;
  vaddr_t pc;
  // the flush refetches a load marked by a memory-ordering violation
  logic   replay;

  modport rob(output valid, output pc, output replay);
  modport sink(input valid, input pc, input replay);
endinterface
