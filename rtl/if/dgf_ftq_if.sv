// fetch to icache: one fetch block a cycle from the fetch-target queue
interface dgf_ftq_if;
  import dgf_pkg::*;

  logic     valid;
  logic     ready;
  vaddr_t   pc;
  ftq_idx_t ftq;

  // restart: drop every block in the icache pipeline and fetch buffer
  logic     flush;

  modport fetch(output valid, output pc, output ftq, output flush, input ready);
  modport icache(input valid, input pc, input ftq, input flush, output ready);
endinterface
