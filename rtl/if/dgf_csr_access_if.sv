// csr access from alu-br at the rob head
// the read is asked in RF2 and answered in EX; the new value goes with the
// completion and is written at commit
interface dgf_csr_access_if;
  import dgf_pkg::*;

  logic           read_valid;
  logic    [11:0] read_addr;
  logic           read_write_intent;
  xlen_t          read_data;
  logic           read_illegal;
  logic           read_seip_external;

  logic           write_valid;
  rob_id_t        write_rob;
  xlen_t          write_data;

  modport pipe(
      output read_valid,
      output read_addr,
      output read_write_intent,
      input read_data,
      input read_illegal,
      input read_seip_external,
      output write_valid,
      output write_rob,
      output write_data
  );
  modport rob(
      input read_valid,
      input read_addr,
      input read_write_intent,
      output read_data,
      output read_illegal,
      output read_seip_external,
      input write_valid,
      input write_rob,
      input write_data
  );
endinterface
