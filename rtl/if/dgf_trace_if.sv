// commit trace of the rob for the bound retire monitor; unused in silicon
interface dgf_trace_if;
  import dgf_pkg::*;

  logic  [COMMIT_WIDTH-1:0]              valid;
  xlen_t [COMMIT_WIDTH-1:0]              pc;
  logic  [COMMIT_WIDTH-1:0][       31:0] insn;
  logic  [COMMIT_WIDTH-1:0]              fused;
  logic  [COMMIT_WIDTH-1:0][       31:0] insn2;
  logic  [COMMIT_WIDTH-1:0]              rd_valid;
  logic  [COMMIT_WIDTH-1:0]              rd_fp;
  areg_t [COMMIT_WIDTH-1:0]              rd;
  preg_t [COMMIT_WIDTH-1:0]              pdst;
  logic  [COMMIT_WIDTH-1:0]              csr_valid;
  logic  [COMMIT_WIDTH-1:0][       11:0] csr_addr;
  xlen_t [COMMIT_WIDTH-1:0]              csr_value;

  logic                                  trap_valid;
  logic                                  trap_interrupt;
  xlen_t                                 trap_cause;
  xlen_t                                 trap_tval;
  xlen_t                                 trap_epc;
  logic  [            31:0]              trap_insn;

  // stores, sc and amo writes committed this cycle, one per commit slot
  logic  [COMMIT_WIDTH-1:0]              store_valid;
  logic  [COMMIT_WIDTH-1:0][PADDR_W-1:0] store_paddr;
  xlen_t [COMMIT_WIDTH-1:0]              store_data;
  logic  [COMMIT_WIDTH-1:0][        3:0] store_size;

  modport rob(
      output valid,
      output pc,
      output insn,
      output fused,
      output insn2,
      output rd_valid,
      output rd_fp,
      output rd,
      output pdst,
      output csr_valid,
      output csr_addr,
      output csr_value,
      output trap_valid,
      output trap_interrupt,
      output trap_cause,
      output trap_tval,
      output trap_epc,
      output trap_insn
  );
  modport lsu(output store_valid, output store_paddr, output store_data, output store_size);
  modport monitor(
      input valid,
      input pc,
      input insn,
      input fused,
      input insn2,
      input rd_valid,
      input rd_fp,
      input rd,
      input pdst,
      input csr_valid,
      input csr_addr,
      input csr_value,
      input trap_valid,
      input trap_interrupt,
      input trap_cause,
      input trap_tval,
      input trap_epc,
      input trap_insn,
      input store_valid,
      input store_paddr,
      input store_data,
      input store_size
  );
endinterface
