// an axi error that no instruction can take, recorded in mbuserr
interface dgf_buserr_if;
  import dgf_pkg::*;

  logic         valid;
  logic   [2:0] kind;
  paddr_t       addr;

  modport source(output valid, output kind, output addr);
  modport rob(input valid, input kind, input addr);
endinterface
