// icache to decode: 32-byte packets with per-halfword valid bits
interface dgf_packet_if;
  import dgf_pkg::*;

  logic                                   valid;
  logic                                   ready;
  vaddr_t                                 pc;
  logic       [FETCH_HALFWORDS-1:0]       halfword_valid;
  logic       [FETCH_HALFWORDS-1:0][15:0] data;
  ftq_idx_t                               ftq;
  logic                                   fault_valid;
  exc_cause_e                             fault_cause;

  modport icache(
      output valid,
      output pc,
      output halfword_valid,
      output data,
      output ftq,
      output fault_valid,
      output fault_cause,
      input ready
  );
  modport decode(
      input valid,
      input pc,
      input halfword_valid,
      input data,
      input ftq,
      input fault_valid,
      input fault_cause,
      output ready
  );
endinterface
