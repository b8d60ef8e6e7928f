// architectural state that the rob's csr file broadcasts to the other units
interface dgf_csr_if;
  import dgf_pkg::*;

  priv_e                     priv;
  // effective privilege of loads and stores (mstatus.MPRV)
  priv_e                     ls_priv;
  logic                      sum;
  logic                      mxr;
  logic  [        3:0]       satp_mode;
  logic  [       15:0]       satp_asid;
  logic  [       43:0]       satp_ppn;
  logic                      adue;
  logic  [        2:0]       frm;
  logic  [        1:0]       fs;
  logic  [NUM_PMP-1:0][ 7:0] pmpcfg;
  logic  [NUM_PMP-1:0][53:0] pmpaddr;
  // one-cycle pulse after a write to satp, a pmp csr or menvcfg
  logic                      tlb_flush;

  modport rob(
      output priv,
      output ls_priv,
      output sum,
      output mxr,
      output satp_mode,
      output satp_asid,
      output satp_ppn,
      output adue,
      output frm,
      output fs,
      output pmpcfg,
      output pmpaddr,
      output tlb_flush
  );
  modport sink(
      input priv,
      input ls_priv,
      input sum,
      input mxr,
      input satp_mode,
      input satp_asid,
      input satp_ppn,
      input adue,
      input frm,
      input fs,
      input pmpcfg,
      input pmpaddr,
      input tlb_flush
  );
endinterface
